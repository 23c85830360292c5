// hce_inline_buf: packet buffer of the inline unit, with its port arbitration and scrubber.
// Function : one SECDED 1R1W RAM (hce_ecc_ram_2p) of DEPTH stream words. Write port: the
//            digest writer, else the ingress, else a scrub write-back or init write. Read port:
//            egress and hash reader in round robin when both request, the scrubber in cycles
//            neither reads. The scrubber (hce_scrub_ctl, INIT = 1) first writes zero to every
//            word, so every word holds a valid code word before it is read; init_done_o stays
//            low until then. Scrub reads are judged live only inside the ring's live region
//            [free_ptr_i, wr_ptr_i).
// Latency  : a granted read returns 2 cycles later on rd_valid_o with its requester
//            (rd_who_o: 0 egress, 1 hash) and tag; a write is visible to reads issued in the
//            next cycle.
// Handshake: egr_req_i / hsh_req_i are offers; *_gnt_o grants them in the same cycle. The
//            ingress write is taken when ing_gnt_o is high (no digest write in that cycle).
module hce_inline_buf
  import hce_pkg::*;
#(
    parameter int unsigned WORD_DATA_W = 146,
    parameter int unsigned DEPTH = 2048,
    parameter int unsigned RD_TAG_W = 7,
    localparam int unsigned AW = $clog2(DEPTH)
) (
    input logic clk_i,  // aclk
    input logic rst_ni,  // aclk reset, active low
    // Write requests
    input logic dg_wr_i,  // digest-writer write (always taken)
    input logic [AW-1:0] dg_addr_i,  // its word address
    input logic [WORD_DATA_W-1:0] dg_data_i,  // its word
    input logic ing_wr_i,  // ingress write offered
    output logic ing_gnt_o,  // ingress write taken
    input logic [AW-1:0] ing_addr_i,  // its word address
    input logic [WORD_DATA_W-1:0] ing_data_i,  // its word
    // Read requests
    input logic egr_req_i,  // egress read offered
    output logic egr_gnt_o,  // taken this cycle
    input logic [AW-1:0] egr_addr_i,  // its word address
    input logic [RD_TAG_W-1:0] egr_tag_i,  // returned with the data
    input logic hsh_req_i,  // hash-reader read offered
    output logic hsh_gnt_o,  // taken this cycle
    input logic [AW-1:0] hsh_addr_i,  // its word address
    input logic [RD_TAG_W-1:0] hsh_tag_i,  // returned with the data
    // Read results (user reads only)
    output logic rd_valid_o,  // a user read returns
    output logic rd_who_o,  // 0 egress, 1 hash reader
    output logic [RD_TAG_W-1:0] rd_tag_o,  // the read's tag
    output logic [WORD_DATA_W-1:0] rd_data_o,  // corrected word
    output logic rd_uncorr_o,  // uncorrectable word
    // Live region for the scrubber
    input logic [AW:0] free_ptr_i,  // oldest live word (with wrap bit)
    input logic [AW:0] wr_ptr_i,  // next word to write (with wrap bit)
    // RAS
    input hce_scrub_ctrl_t scrub_i,  // scrub enable and interval
    output logic init_done_o,  // every word written once after reset
    input hce_ecc_inj_t inj_i,  // injection request
    output logic inj_fired_o,  // injection applied
    output hce_ecc_evt_t evt_o,  // ECC event of a RAM read (user or scrub)
    output logic scrub_uncorr_o,  // scrubber found an uncorrectable live word
    output logic [15:0] scrub_addr_o  // its address
);

  if (DEPTH < 256 || (DEPTH & (DEPTH - 1)) != 0) begin : gen_err_depth
    $error("hce_inline_buf: DEPTH must be a power of 2 of at least 256");
  end

  logic                           scr_rd_req;
  logic         [         AW-1:0] scr_rd_addr;
  logic                           scr_rd_gnt;
  logic                           scr_rd_live;
  logic                           scr_wb_req;
  logic         [         AW-1:0] scr_wb_addr;
  logic         [WORD_DATA_W-1:0] scr_wb_data;
  logic                           scr_wb_gnt;
  logic         [         AW-1:0] scr_uncorr_addr;
  logic                           scr_rsp_scrub;
  logic                           scr_rsp_live;
  logic                           usr_wr;
  logic         [         AW-1:0] usr_wr_addr;
  logic                           ram_wr_en;
  logic         [         AW-1:0] ram_wr_addr;
  logic         [WORD_DATA_W-1:0] ram_wr_data;
  logic                           ram_rd_en;
  logic         [         AW-1:0] ram_rd_addr;
  logic                           ram_rd_valid;
  logic         [WORD_DATA_W-1:0] ram_rd_data;
  hce_ecc_evt_t                   ram_evt;
  logic                           usr_rd;
  logic                           prio_hsh_q;
  logic                           prio_hsh_d;
  logic         [            1:0] usr_s_q;  // user read in flight, stage 1 and 2
  logic         [            1:0] usr_s_d;
  logic         [            1:0] who_s_q;
  logic         [            1:0] who_s_d;
  logic         [   RD_TAG_W-1:0] tag_s1_q;
  logic         [   RD_TAG_W-1:0] tag_s2_q;
  logic         [         AW-1:0] scr_off;
  logic         [         AW-1:0] live_len;

  // ---------------------------------------------------------------------------------------------
  // Read-port arbitration: round robin between egress and hash reader, scrub in free cycles.
  // ---------------------------------------------------------------------------------------------
  assign egr_gnt_o = egr_req_i && (!hsh_req_i || !prio_hsh_q);
  assign hsh_gnt_o = hsh_req_i && (!egr_req_i || prio_hsh_q);
  assign usr_rd = egr_gnt_o || hsh_gnt_o;
  assign prio_hsh_d = egr_gnt_o ? 1'b1 : (hsh_gnt_o ? 1'b0 : prio_hsh_q);

  // The scrubber never reads the word written in the same cycle.
  assign scr_rd_gnt = scr_rd_req && !usr_rd && !(ram_wr_en && (ram_wr_addr == scr_rd_addr));
  assign ram_rd_en = usr_rd || scr_rd_gnt;
  assign ram_rd_addr = egr_gnt_o ? egr_addr_i : (hsh_gnt_o ? hsh_addr_i : scr_rd_addr);

  // Live region: offset from the free pointer below the live length (ring arithmetic).
  assign scr_off = scr_rd_addr - free_ptr_i[AW-1:0];
  assign live_len = wr_ptr_i[AW-1:0] - free_ptr_i[AW-1:0];
  assign scr_rd_live = (wr_ptr_i != free_ptr_i) &&
      ((scr_off < live_len) || (wr_ptr_i[AW] != free_ptr_i[AW] && live_len == '0));

  // ---------------------------------------------------------------------------------------------
  // Write-port arbitration: digest writer, ingress, scrub write-back.
  // ---------------------------------------------------------------------------------------------
  assign ing_gnt_o = ing_wr_i && !dg_wr_i;
  assign usr_wr = dg_wr_i || ing_wr_i;
  assign usr_wr_addr = dg_wr_i ? dg_addr_i : ing_addr_i;
  // No write-back of a word that a user reads in the same cycle.
  assign scr_wb_gnt = scr_wb_req && !usr_wr && !(usr_rd && (ram_rd_addr == scr_wb_addr));
  assign ram_wr_en = usr_wr || scr_wb_gnt;
  assign ram_wr_addr = usr_wr ? usr_wr_addr : scr_wb_addr;
  assign ram_wr_data = dg_wr_i ? dg_data_i : (ing_wr_i ? ing_data_i : scr_wb_data);

  hce_scrub_ctl #(
      .DEPTH  (DEPTH),
      .DATA_W (WORD_DATA_W),
      .RSP_LAT(2),
      .INIT   (1'b1)
  ) u_scrub (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ctrl_i       (scrub_i),
      .init_done_o  (init_done_o),
      .rd_req_o     (scr_rd_req),
      .rd_addr_o    (scr_rd_addr),
      .rd_gnt_i     (scr_rd_gnt),
      .rd_live_i    (scr_rd_live),
      .rsp_valid_i  (ram_rd_valid),
      .rsp_data_i   (ram_rd_data),
      .rsp_corr_i   (ram_evt.corr),
      .rsp_uncorr_i (ram_evt.uncorr),
      .rsp_scrub_o  (scr_rsp_scrub),
      .rsp_live_o   (scr_rsp_live),
      .usr_rd_en_i  (usr_rd),
      .usr_rd_addr_i(ram_rd_addr),
      .usr_wr_en_i  (usr_wr),
      .usr_wr_addr_i(usr_wr_addr),
      .wb_req_o     (scr_wb_req),
      .wb_addr_o    (scr_wb_addr),
      .wb_data_o    (scr_wb_data),
      .wb_gnt_i     (scr_wb_gnt),
      .fixed_o      (),
      .uncorr_o     (scrub_uncorr_o),
      .uncorr_addr_o(scr_uncorr_addr)
  );

  assign scrub_addr_o = 16'(scr_uncorr_addr);

  hce_ecc_ram_2p #(
      .DATA_W(WORD_DATA_W),
      .DEPTH (DEPTH)
  ) u_ram (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .wr_en_i    (ram_wr_en),
      .wr_addr_i  (ram_wr_addr),
      .wr_data_i  (ram_wr_data),
      .rd_en_i    (ram_rd_en),
      .rd_addr_i  (ram_rd_addr),
      .rd_valid_o (ram_rd_valid),
      .rd_data_o  (ram_rd_data),
      .inj_i      (inj_i),
      .inj_skip_i (scr_wb_gnt),
      .inj_fired_o(inj_fired_o),
      .evt_o      (ram_evt)
  );

  // ---------------------------------------------------------------------------------------------
  // Requester and tag of each user read, carried beside the RAM's two cycles.
  // ---------------------------------------------------------------------------------------------
  assign usr_s_d = {usr_s_q[0], usr_rd};
  assign who_s_d = {who_s_q[0], hsh_gnt_o};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prio_hsh_q <= 1'b0;
      usr_s_q    <= '0;
      who_s_q    <= '0;
    end else begin
      prio_hsh_q <= prio_hsh_d;
      usr_s_q    <= usr_s_d;
      who_s_q    <= who_s_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (usr_rd) begin
      tag_s1_q <= egr_gnt_o ? egr_tag_i : hsh_tag_i;
    end
    if (usr_s_q[0]) begin
      tag_s2_q <= tag_s1_q;
    end
  end

  assign rd_valid_o = ram_rd_valid && usr_s_q[1];
  assign rd_who_o = who_s_q[1];
  assign rd_tag_o = tag_s2_q;
  assign rd_data_o = ram_rd_data;
  assign rd_uncorr_o = ram_evt.uncorr;
  // Events of user reads and of live scrub reads; a scrub read outside the live region is
  // neither counted nor reported.
  assign evt_o = (ram_rd_valid && scr_rsp_scrub && !scr_rsp_live) ? '0 : ram_evt;

endmodule
