// hce_cts_tree_stack: node-stack RAM of the tree sequencer with its port arbitration and RAS.
// Function : STACK_ENTRIES slots of NODE_WORDS 64-bit words in one SECDED 1R1W RAM
//            (hce_ecc_ram_2p) at word address {slot, word}. Write port: read-data words of
//            the sequencer (leaves, spill fills; always granted), then feedback words, then the
//            scrubber. Read port: pass message reads, then output-burst reads (spill bursts,
//            the one-leaf root), then the scrubber. Injection flips bits of the next user
//            write only; the scrubber zeroes the RAM after reset and then scrubs in free port
//            cycles, skipping the words of slots that are not live (slot_live_i at the grant:
//            free, or no job open), whose results give no write-back, event or report; evt_o
//            reports every other read with a corrected or uncorrectable word.
// Latency  : read result (corrected, registered) 2 cycles after the grant, tagged with its
//            requester; a write is seen by every read granted in a later cycle. No user
//            access before init_done_o (STACK_ENTRIES * NODE_WORDS cycles after reset).
// Handshake: request/grant per port, grants combinational from the requests (the requesters
//            hold their requests in flops) and rd_hold_i (no read grant while it is high). Users never read and write one word in one cycle
//            (slot allocation); the scrub grants exclude the word of a user access.
module hce_cts_tree_stack
  import hce_pkg::*;
#(
    parameter int unsigned STACK_ENTRIES = 64,
    parameter int unsigned NODE_WORDS = 8,
    localparam int unsigned RAM_DEPTH = STACK_ENTRIES * NODE_WORDS,
    localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH)
) (
    input  logic                                clk_i,          // eclk
    input  logic                                rst_ni,         // async reset, active low
    // Write port A: sequencer read data (never refused)
    input  logic                                a_wr_en_i,      // write this cycle
    input  logic            [   RAM_ADDR_W-1:0] a_wr_addr_i,    // word address
    input  logic            [       WORD_W-1:0] a_wr_data_i,    // word
    // Write port B: feedback words
    input  logic                                b_wr_req_i,     // write request
    input  logic            [   RAM_ADDR_W-1:0] b_wr_addr_i,    // word address
    input  logic            [       WORD_W-1:0] b_wr_data_i,    // word
    output logic                                b_wr_gnt_o,     // written this cycle
    // Read port M: pass message
    input  logic                                m_rd_req_i,     // read request
    input  logic            [   RAM_ADDR_W-1:0] m_rd_addr_i,    // word address
    output logic                                m_rd_gnt_o,     // read issued this cycle
    // Read port O: output bursts
    input  logic                                o_rd_req_i,     // read request
    input  logic            [   RAM_ADDR_W-1:0] o_rd_addr_i,    // word address
    output logic                                o_rd_gnt_o,     // read issued this cycle
    // No read grant (user or scrub) this cycle: the RAS event merge of two banks is not empty
    input  logic                                rd_hold_i,      // reads wait
    // Read results, 2 cycles after the grant
    output logic                                m_rd_valid_o,   // result of a port M read
    output logic                                o_rd_valid_o,   // result of a port O read
    output logic            [       WORD_W-1:0] rd_data_o,      // corrected word
    output logic                                rd_uncorr_o,    // double-bit error in it
    output logic            [             15:0] rd_addr_o,      // its RAM word address
    // Status
    output logic                                init_done_o,    // RAM zeroed after reset
    // RAS
    input  hce_ecc_inj_t                        inj_i,          // RAM_NODE_STACK injection
    output logic                                inj_fired_o,    // injection applied
    output hce_ecc_evt_t                        evt_o,          // ECC event of a read
    input  hce_scrub_ctrl_t                     scrub_i,        // scrub control
    input  logic            [STACK_ENTRIES-1:0] slot_live_i,    // slot holds a node of the job
    output logic                                scrub_valid_o,  // scrub: uncorrectable word
    output logic            [             15:0] scrub_addr_o    // its word address
);

  if (STACK_ENTRIES < 2) begin : gen_err_entries
    $error("hce_cts_tree_stack: STACK_ENTRIES must be at least 2");
  end
  if (RAM_DEPTH != (1 << RAM_ADDR_W)) begin : gen_err_pow2
    $error("hce_cts_tree_stack: STACK_ENTRIES * NODE_WORDS must be a power of two");
  end
  if ((NODE_WORDS & (NODE_WORDS - 1)) != 0) begin : gen_err_node_words
    $error("hce_cts_tree_stack: NODE_WORDS must be a power of two");
  end
  if (RAM_ADDR_W > 16) begin : gen_err_addr_w
    $error("hce_cts_tree_stack: the RAM word address must fit 16 bits");
  end

  logic                          usr_rd;
  logic                          usr_wr;
  logic         [RAM_ADDR_W-1:0] usr_rd_addr;
  logic         [RAM_ADDR_W-1:0] usr_wr_addr;
  logic         [    WORD_W-1:0] usr_wr_data;
  logic                          ram_rd_en;
  logic         [RAM_ADDR_W-1:0] ram_rd_addr;
  logic                          ram_rd_valid;
  logic         [    WORD_W-1:0] ram_rd_data;
  logic                          ram_wr_en;
  logic         [RAM_ADDR_W-1:0] ram_wr_addr;
  logic         [    WORD_W-1:0] ram_wr_data;
  hce_ecc_evt_t                  ram_evt;
  logic                          sc_init_done;
  logic                          sc_rd_req;
  logic         [RAM_ADDR_W-1:0] sc_rd_addr;
  logic                          sc_rd_gnt;
  logic                          sc_wb_req;
  logic         [RAM_ADDR_W-1:0] sc_wb_addr;
  logic         [    WORD_W-1:0] sc_wb_data;
  logic                          sc_wb_gnt;
  logic         [RAM_ADDR_W-1:0] sc_uncorr_addr;
  // Read tags through the RAM cycle (s1) and the decode register (s2)
  logic                          m_s1_q;
  logic                          m_s2_q;
  logic                          o_s1_q;
  logic                          o_s2_q;
  logic                          sc_rsp_scrub;
  logic                          sc_rsp_live;

  // ---------------------------------------------------------------------------------------------
  // Port arbitration
  // ---------------------------------------------------------------------------------------------
  assign b_wr_gnt_o  = b_wr_req_i & ~a_wr_en_i & sc_init_done;
  assign usr_wr      = (a_wr_en_i | b_wr_req_i) & sc_init_done;
  assign usr_wr_addr = a_wr_en_i ? a_wr_addr_i : b_wr_addr_i;
  assign usr_wr_data = a_wr_en_i ? a_wr_data_i : b_wr_data_i;

  assign m_rd_gnt_o  = m_rd_req_i & sc_init_done & ~rd_hold_i;
  assign o_rd_gnt_o  = o_rd_req_i & ~m_rd_req_i & sc_init_done & ~rd_hold_i;
  assign usr_rd      = (m_rd_req_i | o_rd_req_i) & sc_init_done & ~rd_hold_i;
  assign usr_rd_addr = m_rd_req_i ? m_rd_addr_i : o_rd_addr_i;

  // A scrub read never meets a user write of its word in one cycle, and a scrub write-back
  // never meets a user read of its word (the RAM does not define either case).
  assign sc_rd_gnt   = sc_rd_req & ~usr_rd & ~rd_hold_i & ~(usr_wr & (usr_wr_addr == sc_rd_addr));
  assign sc_wb_gnt   = sc_wb_req & ~usr_wr & ~(usr_rd & (usr_rd_addr == sc_wb_addr));

  assign ram_rd_en   = usr_rd | sc_rd_gnt;
  assign ram_rd_addr = usr_rd ? usr_rd_addr : sc_rd_addr;
  assign ram_wr_en   = usr_wr | sc_wb_gnt;
  assign ram_wr_addr = usr_wr ? usr_wr_addr : sc_wb_addr;
  assign ram_wr_data = usr_wr ? usr_wr_data : sc_wb_data;

  // Injection targets the next user write: a scrub write-back or initialization write never
  // takes it (the wrapper's inj_skip_i); one flip per arm (the wrapper's one-shot).

  // ---------------------------------------------------------------------------------------------
  // RAM and scrubber
  // ---------------------------------------------------------------------------------------------
  hce_ecc_ram_2p #(
      .DATA_W(WORD_W),
      .DEPTH (RAM_DEPTH)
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
      .inj_skip_i (sc_wb_gnt),
      .inj_fired_o(inj_fired_o),
      .evt_o      (ram_evt)
  );

  hce_scrub_ctl #(
      .DEPTH  (RAM_DEPTH),
      .DATA_W (WORD_W),
      .RSP_LAT(2),
      .INIT   (1'b1)
  ) u_scrub (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ctrl_i       (scrub_i),
      .init_done_o  (sc_init_done),
      .rd_req_o     (sc_rd_req),
      .rd_addr_o    (sc_rd_addr),
      .rd_gnt_i     (sc_rd_gnt),
      .rd_live_i    (slot_live_i[sc_rd_addr[RAM_ADDR_W-1:$clog2(NODE_WORDS)]]),
      .rsp_valid_i  (ram_rd_valid),
      .rsp_data_i   (ram_rd_data),
      .rsp_corr_i   (ram_evt.corr),
      .rsp_uncorr_i (ram_evt.uncorr),
      .rsp_scrub_o  (sc_rsp_scrub),
      .rsp_live_o   (sc_rsp_live),
      .usr_rd_en_i  (usr_rd),
      .usr_rd_addr_i(usr_rd_addr),
      .usr_wr_en_i  (usr_wr),
      .usr_wr_addr_i(usr_wr_addr),
      .wb_req_o     (sc_wb_req),
      .wb_addr_o    (sc_wb_addr),
      .wb_data_o    (sc_wb_data),
      .wb_gnt_i     (sc_wb_gnt),
      .fixed_o      (),
      .uncorr_o     (scrub_valid_o),
      .uncorr_addr_o(sc_uncorr_addr)
  );

  assign scrub_addr_o = 16'(sc_uncorr_addr);

  // ---------------------------------------------------------------------------------------------
  // Read tags
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_s1_q <= 1'b0;
      m_s2_q <= 1'b0;
      o_s1_q <= 1'b0;
      o_s2_q <= 1'b0;
    end else begin
      m_s1_q <= m_rd_gnt_o;
      m_s2_q <= m_s1_q;
      o_s1_q <= o_rd_gnt_o;
      o_s2_q <= o_s1_q;
    end
  end

  assign m_rd_valid_o = ram_rd_valid & m_s2_q;
  assign o_rd_valid_o = ram_rd_valid & o_s2_q;
  assign rd_data_o    = ram_rd_data;
  assign rd_uncorr_o  = ram_evt.uncorr;
  assign rd_addr_o    = ram_evt.addr;
  assign init_done_o  = sc_init_done;
  // The event of a scrub read of a slot that was not live is dropped with its result.
  assign evt_o        = (sc_rsp_scrub && !sc_rsp_live) ? '0 : ram_evt;

endmodule
