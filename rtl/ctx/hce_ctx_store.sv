// hce_ctx_store: saved contexts of the engine (eclk), one SECDED 1R1W RAM for all clusters.
// Function : NUM_CONTEXTS slots of CTX_SLOT_WORDS 64-bit words at RAM address {slot, widx}.
//            Word-by-word round-robin arbitration of the cluster ports, READs on the read port
//            and WRITEs on the write port independently (hce_ctx_arb); slot valid bits and
//            invalidation reports (hce_ctx_valid); background scrub in free port cycles
//            (hce_scrub_ctl); zeroing after reset slot by slot beside the traffic
//            (hce_ctx_sweep: a WRITE waits until its slot is swept, a READ of a slot not yet
//            swept is answered with zero). A READ taken in the same cycle as a WRITE of the same
//            word returns the written word (bypass), so the RAM never reads and writes one
//            address in one cycle.
// Latency  : request taken in cycle t, RAM cycle t + 1, READ response in cycle t + 3. A WRITE
//            taken in cycle t is seen by every READ taken in cycle t or later. Requests are
//            taken from the first cycle after reset; the first WRITE of a slot not yet swept
//            waits up to (NUM_CORES + 1) * CTX_SLOT_WORDS free write-port cycles.
// Handshake: per port valid/ready requests (ready combinational from the arbiters, see
//            hce_ctx_arb); responses without ready, one per READ, in request order.
module hce_ctx_store
  import hce_pkg::*;
#(
    parameter int unsigned NUM_CORES    = 4,
    parameter int unsigned NUM_CONTEXTS = 64
) (
    input  logic                               clk_i,                // eclk
    input  logic                               rst_ni,               // async reset, active low
    // Cluster ports
    input  logic            [   NUM_CORES-1:0] req_valid_i,          // request offered
    output logic            [   NUM_CORES-1:0] req_ready_o,          // request taken
    input  hce_ctx_req_t    [   NUM_CORES-1:0] req_i,                // request word
    output logic            [   NUM_CORES-1:0] rsp_valid_o,          // READ response
    output hce_ctx_rsp_t    [   NUM_CORES-1:0] rsp_o,                // response word
    // Slot state (dispatcher, engine registers)
    output logic            [NUM_CONTEXTS-1:0] slot_valid_o,         // valid bit per slot
    output logic                               inval_valid_o,        // slot invalidated
    output logic            [  CTX_SLOT_W-1:0] inval_slot_o,         // its slot
    input  logic                               csr_inval_valid_i,    // REG_CTX_INVALIDATE
    input  logic            [  CTX_SLOT_W-1:0] csr_inval_slot_i,     // its slot
    output logic                               init_done_o,          // RAM initialized
    // RAS
    input  hce_ecc_inj_t                       inj_i,                // RAM_CTX injection
    output logic                               inj_fired_o,          // injection applied
    input  hce_scrub_ctrl_t                    scrub_i,              // scrub control
    output logic                               scrub_uncorr_o,       // scrub: uncorrectable word
    output logic            [            15:0] scrub_uncorr_addr_o,  // its word address
    output hce_ecc_evt_t                       evt_o                 // ECC event, word address
);

  localparam int unsigned DEPTH = NUM_CONTEXTS * CTX_SLOT_WORDS;
  localparam int unsigned RAM_ADDR_W = $clog2(DEPTH);
  localparam int unsigned PORT_W = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1;
  localparam int unsigned FULL_W = CTX_SLOT_W + CTX_WIDX_W;
  localparam int unsigned SLOT_IDX_W = (NUM_CONTEXTS > 1) ? $clog2(NUM_CONTEXTS) : 1;

  if (NUM_CORES < 1 || NUM_CORES > 4) begin : gen_err_cores
    $error("hce_ctx_store: NUM_CORES must be 1 to 4");
  end
  if (NUM_CONTEXTS < 1 || NUM_CONTEXTS > (1 << CTX_SLOT_W)) begin : gen_err_contexts
    $error("hce_ctx_store: NUM_CONTEXTS must be 1 to 64");
  end

  // RAM cycle (s1)
  logic                                            rd_valid_s1;
  logic         [      PORT_W-1:0]                 rd_port_s1;
  logic                                            rd_range_s1;
  logic         [  CTX_SLOT_W-1:0]                 rd_slot_s1;
  logic         [  CTX_WIDX_W-1:0]                 rd_widx_s1;
  logic                                            rd_slot_valid_s1;
  logic                                            wr_valid_s1;
  logic         [  CTX_SLOT_W-1:0]                 wr_slot_s1;
  logic         [  CTX_WIDX_W-1:0]                 wr_widx_s1;
  logic                                            wr_set_s1;
  logic         [      WORD_W-1:0]                 wr_data_s1;
  logic         [   NUM_CORES-1:0]                 inv_valid_s1;
  logic         [   NUM_CORES-1:0][CTX_SLOT_W-1:0] inv_slot_s1;
  logic         [      FULL_W-1:0]                 rd_full_s1;
  logic         [      FULL_W-1:0]                 wr_full_s1;
  logic                                            byp_s1;
  logic                                            usr_rd_s1;
  // RAM ports
  logic                                            ram_rd_en;
  logic         [  RAM_ADDR_W-1:0]                 ram_rd_addr;
  logic                                            ram_rd_valid;
  logic         [      WORD_W-1:0]                 ram_rd_data;
  logic                                            ram_wr_en;
  logic         [  RAM_ADDR_W-1:0]                 ram_wr_addr;
  logic         [      WORD_W-1:0]                 ram_wr_data;
  hce_ecc_evt_t                                    ram_evt;
  // Scrub slots
  logic                                            sc_rd_req;
  logic         [  RAM_ADDR_W-1:0]                 sc_rd_addr;
  logic                                            sc_rd_gnt;
  logic                                            sc_wb_req;
  logic         [  RAM_ADDR_W-1:0]                 sc_wb_addr;
  logic         [      WORD_W-1:0]                 sc_wb_data;
  logic                                            sc_wb_gnt;
  logic         [  RAM_ADDR_W-1:0]                 sc_uncorr_addr;
  // Sweep after reset
  logic         [NUM_CONTEXTS-1:0]                 sw_clean;
  logic         [NUM_CONTEXTS-1:0]                 sw_want;
  logic         [   NUM_CORES-1:0]                 sw_wr_ok;
  logic                                            sw_we;
  logic         [  RAM_ADDR_W-1:0]                 sw_addr;
  logic                                            sw_done;
  logic                                            rd_clean_s1;
  logic                                            usr_wr_en;
  logic         [  RAM_ADDR_W-1:0]                 usr_wr_addr;
  // Read tags: decode (s2) and result (s3) cycles
  logic                                            usr_v_s2_q;
  logic                                            usr_v_s3_q;
  logic                                            scr_sv_s1;  // scrubbed slot valid at the grant
  logic                                            sc_rsp_scrub;
  logic                                            sc_rsp_live;
  logic                                            scr_skip_s3;  // scrub result of an invalid slot
  logic         [      PORT_W-1:0]                 port_s2_q;
  logic         [      PORT_W-1:0]                 port_s3_q;
  logic         [  CTX_SLOT_W-1:0]                 slot_s2_q;
  logic         [  CTX_SLOT_W-1:0]                 slot_s3_q;
  logic                                            sv_s2_q;
  logic                                            sv_s3_q;
  logic                                            byp_s2_q;
  logic                                            byp_s3_q;
  logic         [      WORD_W-1:0]                 byp_data_s2_q;
  logic         [      WORD_W-1:0]                 byp_data_s3_q;
  logic                                            ecc_inval_s3;
  hce_ctx_rsp_t                                    rsp_s3;

  // ---------------------------------------------------------------------------------------------
  // Arbitration and the RAM-cycle stage
  // ---------------------------------------------------------------------------------------------
  hce_ctx_arb #(
      .NUM_CORES   (NUM_CORES),
      .NUM_CONTEXTS(NUM_CONTEXTS)
  ) u_arb (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .en_i          (1'b1),
      .wr_ok_i       (sw_wr_ok),
      .req_valid_i   (req_valid_i),
      .req_ready_o   (req_ready_o),
      .req_i         (req_i),
      .rd_valid_s1_o (rd_valid_s1),
      .rd_port_s1_o  (rd_port_s1),
      .rd_range_s1_o (rd_range_s1),
      .rd_slot_s1_o  (rd_slot_s1),
      .rd_widx_s1_o  (rd_widx_s1),
      .wr_valid_s1_o (wr_valid_s1),
      .wr_slot_s1_o  (wr_slot_s1),
      .wr_widx_s1_o  (wr_widx_s1),
      .wr_set_s1_o   (wr_set_s1),
      .wr_data_s1_o  (wr_data_s1),
      .inv_valid_s1_o(inv_valid_s1),
      .inv_slot_s1_o (inv_slot_s1)
  );

  assign rd_full_s1 = {rd_slot_s1, rd_widx_s1};
  assign wr_full_s1 = {wr_slot_s1, wr_widx_s1};

  // ---------------------------------------------------------------------------------------------
  // Sweep after reset: a WRITE is granted only for a swept slot; the sweep takes a slot that a
  // WRITE waits for first, and writes in cycles without a cluster WRITE in the RAM cycle.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    sw_want  = '0;
    sw_wr_ok = '1;
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      if ((req_i[c].op == CTX_OP_WRITE) && (int'(req_i[c].slot) < int'(NUM_CONTEXTS))) begin
        sw_wr_ok[c] = sw_clean[SLOT_IDX_W'(req_i[c].slot)];
        if (req_valid_i[c]) begin
          sw_want[SLOT_IDX_W'(req_i[c].slot)] = 1'b1;
        end
      end
    end
  end

  hce_ctx_sweep #(
      .NUM_CONTEXTS(NUM_CONTEXTS)
  ) u_sweep (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .want_i   (sw_want),
      .wr_free_i(!wr_valid_s1),
      .wr_en_o  (sw_we),
      .wr_addr_o(sw_addr),
      .clean_o  (sw_clean),
      .done_o   (sw_done)
  );

  assign rd_clean_s1 = rd_range_s1 && sw_clean[SLOT_IDX_W'(rd_slot_s1)];

  // A READ and a WRITE of one word in the same RAM cycle: the READ takes the written word and
  // does not access the RAM. A READ of a slot that does not exist, or of one not yet swept
  // (never saved since the reset), is answered with zero. The sweep never writes a swept slot
  // and a cluster WRITE never names a slot not yet swept, so neither meets a RAM READ of the
  // word it writes.
  assign byp_s1 = rd_valid_s1 & (~rd_clean_s1 | (wr_valid_s1 & (rd_full_s1 == wr_full_s1)));
  assign usr_rd_s1 = rd_valid_s1 & ~byp_s1;

  // Scrub read only in a cycle with no user READ and not of the word being written; scrub
  // write-back only in a cycle with no user WRITE or sweep write and not of the word being
  // read.
  assign usr_wr_en = wr_valid_s1 | sw_we;
  assign usr_wr_addr = wr_valid_s1 ? RAM_ADDR_W'(wr_full_s1) : sw_addr;
  assign sc_rd_gnt = sc_rd_req & ~rd_valid_s1 & ~(usr_wr_en & (usr_wr_addr == sc_rd_addr));
  assign sc_wb_gnt = sc_wb_req & ~usr_wr_en &
      ~(usr_rd_s1 & (RAM_ADDR_W'(rd_full_s1) == sc_wb_addr));

  assign ram_rd_en = usr_rd_s1 | sc_rd_gnt;
  assign ram_rd_addr = rd_valid_s1 ? RAM_ADDR_W'(rd_full_s1) : sc_rd_addr;
  assign ram_wr_en = usr_wr_en | sc_wb_gnt;
  assign ram_wr_addr = usr_wr_en ? usr_wr_addr : sc_wb_addr;
  assign ram_wr_data = wr_valid_s1 ? wr_data_s1 : (sw_we ? '0 : sc_wb_data);

  // Injection targets the next cluster WRITE: a scrub write-back or sweep write never takes it
  // (the wrapper's inj_skip_i); one flip per arm (the wrapper's one-shot).
  hce_ecc_ram_2p #(
      .DATA_W(WORD_W),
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
      .inj_skip_i (~wr_valid_s1),
      .inj_fired_o(inj_fired_o),
      .evt_o      (ram_evt)
  );

  hce_scrub_ctl #(
      .DEPTH  (DEPTH),
      .DATA_W (WORD_W),
      .RSP_LAT(2),
      .INIT   (1'b0)
  ) u_scrub (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ctrl_i       (scrub_i),
      .init_done_o  (),
      .rd_req_o     (sc_rd_req),
      .rd_addr_o    (sc_rd_addr),
      .rd_gnt_i     (sc_rd_gnt),
      .rd_live_i    (scr_sv_s1),
      .rsp_valid_i  (ram_rd_valid),
      .rsp_data_i   (ram_rd_data),
      .rsp_corr_i   (ram_evt.corr),
      .rsp_uncorr_i (ram_evt.uncorr),
      .rsp_scrub_o  (sc_rsp_scrub),
      .rsp_live_o   (sc_rsp_live),
      .usr_rd_en_i  (usr_rd_s1),
      .usr_rd_addr_i(RAM_ADDR_W'(rd_full_s1)),
      .usr_wr_en_i  (usr_wr_en),
      .usr_wr_addr_i(usr_wr_addr),
      .wb_req_o     (sc_wb_req),
      .wb_addr_o    (sc_wb_addr),
      .wb_data_o    (sc_wb_data),
      .wb_gnt_i     (sc_wb_gnt),
      .fixed_o      (),
      .uncorr_o     (scrub_uncorr_o),
      .uncorr_addr_o(sc_uncorr_addr)
  );

  assign scrub_uncorr_addr_o = 16'(sc_uncorr_addr);

  // ---------------------------------------------------------------------------------------------
  // Slot valid bits. A user READ with an uncorrectable word invalidates its slot; a scrub read
  // does not (the word may be one the slot's algorithm never uses, and its next user read
  // reports it), it only reports the event.
  // ---------------------------------------------------------------------------------------------
  hce_ctx_valid #(
      .NUM_CORES   (NUM_CORES),
      .NUM_CONTEXTS(NUM_CONTEXTS)
  ) u_valid (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .set_i        (wr_valid_s1 & wr_set_s1),
      .set_slot_i   (wr_slot_s1),
      .inv_valid_i  (inv_valid_s1),
      .inv_slot_i   (inv_slot_s1),
      .csr_valid_i  (csr_inval_valid_i),
      .csr_slot_i   (csr_inval_slot_i),
      .ecc_valid_i  (ecc_inval_s3),
      .ecc_slot_i   (slot_s3_q),
      .rd_slot_i    (rd_slot_s1),
      .rd_valid_o   (rd_slot_valid_s1),
      .slot_valid_o (slot_valid_o),
      .inval_valid_o(inval_valid_o),
      .inval_slot_o (inval_slot_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Read tags through the wrapper's two cycles
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      usr_v_s2_q <= 1'b0;
      usr_v_s3_q <= 1'b0;
    end else begin
      usr_v_s2_q <= rd_valid_s1;
      usr_v_s3_q <= usr_v_s2_q;
    end
  end

  // A scrub read of a slot that is not valid (never saved, or invalidated after an
  // uncorrectable word) is a read of words no user will read before a save rewrites them: the
  // slot's valid bit at the grant goes with the read through the scrub controller, which drops
  // the result (no write-back, no report); its event is masked here, so a bad word left in an
  // invalidated slot is not reported again on every pass.
  if (NUM_CONTEXTS > 1) begin : gen_scr_sv
    assign scr_sv_s1 = slot_valid_o[sc_rd_addr[RAM_ADDR_W-1:CTX_WIDX_W]];
  end else begin : gen_scr_sv_one
    assign scr_sv_s1 = slot_valid_o[0];
  end

  assign scr_skip_s3 = sc_rsp_scrub & ~sc_rsp_live;

  always_ff @(posedge clk_i) begin
    if (rd_valid_s1) begin
      port_s2_q <= rd_port_s1;
      slot_s2_q <= rd_slot_s1;
      sv_s2_q   <= rd_slot_valid_s1;
      byp_s2_q  <= byp_s1;
    end
    if (byp_s1) begin
      byp_data_s2_q <= rd_clean_s1 ? wr_data_s1 : '0;
    end
    if (usr_v_s2_q) begin
      port_s3_q <= port_s2_q;
      slot_s3_q <= slot_s2_q;
      sv_s3_q   <= sv_s2_q;
      byp_s3_q  <= byp_s2_q;
    end
    if (usr_v_s2_q && byp_s2_q) begin
      byp_data_s3_q <= byp_data_s2_q;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Responses: one word for all ports, valid on the requester's port only
  // ---------------------------------------------------------------------------------------------
  assign ecc_inval_s3 = usr_v_s3_q & ~byp_s3_q & ram_evt.uncorr;

  always_comb begin
    rsp_s3            = '0;
    rsp_s3.rdata      = byp_s3_q ? byp_data_s3_q : ram_rd_data;
    rsp_s3.slot_valid = sv_s3_q;
    rsp_s3.corr       = ~byp_s3_q & ram_evt.corr;
    rsp_s3.uncorr     = ~byp_s3_q & ram_evt.uncorr;
  end

  always_comb begin
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      rsp_valid_o[c] = usr_v_s3_q & (port_s3_q == PORT_W'(c));
      rsp_o[c]       = rsp_s3;
    end
  end

  assign evt_o       = scr_skip_s3 ? '0 : ram_evt;
  assign init_done_o = sw_done;

endmodule
