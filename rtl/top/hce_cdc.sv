// hce_cdc: every clock-domain crossing of Abacus-HCE, built from the common cells only.
// Function : a->e: engine commands (jobs and engine aborts, hce_async_fifo depth 4), read data
//            of each stream {core, lane} (meta and data, hce_async_fifo depth 8 per stream),
//            CSR requests (hce_req_ack_sync), key loads and zeroizes (hce_async_fifo depth 4
//            with CLEAR: an entry is zeroed once the key store has taken its operation).
//            e->a: read commands (hce_async_fifo depth 4),
//            output words (hce_async_fifo depth 8: one word per eclk cycle), CSR responses
//            (hce_req_ack_sync), RAS events (hce_async_fifo depth 4). a->e levels: the write
//            DMA's rewind-done toggles, one per job id, each bit through hce_sync_2ff (each
//            bit is a flop of its own and means one thing); the CSR block's INJ_LOCK flop.
//            Asynchronous input: the life-cycle injection enable inj_en_i, synchronized into
//            both domains (reset value 0: injection disabled). MASKED_KECCAK: entropy words
//            a->e (ENT_W = 32: two words paired low first into one 64-bit word in an aclk
//            register; hce_async_fifo depth 8), ERR_CAUSE_ENTROPY event pulses e->a
//            (hce_pulse_sync; the source spaces them). No other signal crosses.
// Latency  : 3 to 4 cycles of the reading clock per FIFO word; a CSR request and its response
//            take 3 to 4 cycles of the receiving clock per direction.
// Handshake: valid/ready on every port. Both resets must be asserted together (hce_reset).
// Port prefixes: a_ ports are in the aclk domain, e_ ports in the eclk domain.
module hce_cdc
  import hce_pkg::*;
  import hce_disp_pkg::*;
#(
    parameter  int unsigned NUM_CORES     = 4,
    parameter  int unsigned AXI_DATA_W    = 128,
    parameter  bit          MASKED_KECCAK = 0,             // entropy crossing present
    parameter  int unsigned ENT_W         = 64,            // entropy port word, 32 or 64 bits
    localparam int unsigned NumStreams    = 2 * NUM_CORES
) (
    input  logic                                           aclk_i,
    input  logic                                           arst_ni,
    input  logic                                           eclk_i,
    input  logic                                           erst_ni,
    // Engine commands: queue manager (aclk) -> dispatcher (eclk)
    input  logic                                           a_cmd_valid_i,
    output logic                                           a_cmd_ready_o,
    input  hce_eng_cmd_t                                   a_cmd_i,
    output logic                                           e_cmd_valid_o,
    input  logic                                           e_cmd_ready_i,
    output hce_eng_cmd_t                                   e_cmd_o,
    // Read commands: read-command arbiter (eclk) -> read DMA (aclk)
    input  logic                                           e_rd_cmd_valid_i,
    output logic                                           e_rd_cmd_ready_o,
    input  hce_rd_cmd_t                                    e_rd_cmd_i,
    output logic                                           a_rd_cmd_valid_o,
    input  logic                                           a_rd_cmd_ready_i,
    output hce_rd_cmd_t                                    a_rd_cmd_o,
    // Read data per stream: read DMA (aclk) -> clusters (eclk)
    input  logic          [NumStreams-1:0]                 a_rd_valid_i,
    output logic          [NumStreams-1:0]                 a_rd_ready_o,
    input  hce_rd_meta_t  [NumStreams-1:0]                 a_rd_meta_i,
    input  logic          [NumStreams-1:0][AXI_DATA_W-1:0] a_rd_data_i,
    output logic          [NumStreams-1:0]                 e_rd_valid_o,
    input  logic          [NumStreams-1:0]                 e_rd_ready_i,
    output hce_rd_meta_t  [NumStreams-1:0]                 e_rd_meta_o,
    output logic          [NumStreams-1:0][AXI_DATA_W-1:0] e_rd_data_o,
    // Output words: output arbiter (eclk) -> write DMA (aclk)
    input  logic                                           e_out_valid_i,
    output logic                                           e_out_ready_o,
    input  hce_out_word_t                                  e_out_i,
    output logic                                           a_out_valid_o,
    input  logic                                           a_out_ready_i,
    output hce_out_word_t                                  a_out_o,
    // Rewind-done toggles: write DMA (aclk) -> output arbiter (eclk), one bit per job id
    input  logic          [MAX_WINDOW-1:0]                 a_rew_tgl_i,
    output logic          [MAX_WINDOW-1:0]                 e_rew_tgl_o,
    // Spill credits returned: write DMA (aclk, Gray count per core) -> output arbiter (eclk)
    input  hce_spill_cr_t [ NUM_CORES-1:0]                 a_spill_ret_i,
    output hce_spill_cr_t [ NUM_CORES-1:0]                 e_spill_ret_o,
    // Injection locks: life-cycle enable (from a flop of the life-cycle controller) and INJ_LOCK
    input  logic                                           inj_en_i,
    output logic                                           a_inj_en_o,
    input  logic                                           a_inj_lock_i,
    output logic                                           e_inj_allow_o,
    // CSR requests: CSR block (aclk) -> engine registers (eclk)
    input  logic                                           a_csr_req_valid_i,
    output logic                                           a_csr_req_ready_o,
    input  hce_csr_req_t                                   a_csr_req_i,
    output logic                                           e_csr_req_valid_o,
    input  logic                                           e_csr_req_ready_i,
    output hce_csr_req_t                                   e_csr_req_o,
    // Key loads and zeroizes: key-load arbiter (aclk) -> key store (eclk)
    input  logic                                           a_key_valid_i,
    output logic                                           a_key_ready_o,
    input  hce_key_load_t                                  a_key_i,
    input  logic          [     KEY_W-1:0]                 a_key1_i,
    output logic                                           e_key_valid_o,
    input  logic                                           e_key_ready_i,
    output hce_key_load_t                                  e_key_o,
    output logic          [     KEY_W-1:0]                 e_key1_o,
    // CSR responses: engine registers (eclk) -> CSR block (aclk)
    input  logic                                           e_csr_rsp_valid_i,
    output logic                                           e_csr_rsp_ready_o,
    input  hce_csr_rsp_t                                   e_csr_rsp_i,
    output logic                                           a_csr_rsp_valid_o,
    input  logic                                           a_csr_rsp_ready_i,
    output hce_csr_rsp_t                                   a_csr_rsp_o,
    // RAS events: engine (eclk) -> CSR block RAS counters (aclk)
    input  logic                                           e_ras_valid_i,
    output logic                                           e_ras_ready_o,
    input  hce_ras_evt_t                                   e_ras_i,
    output logic                                           a_ras_valid_o,
    input  logic                                           a_ras_ready_i,
    output hce_ras_evt_t                                   a_ras_o,
    // Entropy words: SoC entropy network (aclk) -> PRNG seed distribution (eclk)
    input  logic                                           a_ent_valid_i,
    output logic                                           a_ent_ready_o,
    input  logic          [     ENT_W-1:0]                 a_ent_data_i,
    output logic                                           e_ent_valid_o,
    input  logic                                           e_ent_ready_i,
    output logic          [          63:0]                 e_ent_data_o,
    // ERR_CAUSE_ENTROPY events: seed distribution (eclk) -> CSR block (aclk)
    input  logic                                           e_ent_evt_i,
    output logic                                           a_ent_evt_o
);

  if (NUM_CORES < 1 || NUM_CORES > MAX_CORES) begin : gen_err_cores
    $error("hce_cdc: NUM_CORES must be 1..4");
  end
  if (AXI_DATA_W != 64 && AXI_DATA_W != 128) begin : gen_err_data_w
    $error("hce_cdc: AXI_DATA_W must be 64 or 128");
  end
  if (ENT_W != 32 && ENT_W != 64) begin : gen_err_ent_w
    $error("hce_cdc: ENT_W must be 32 or 64");
  end

  localparam int unsigned CmdW = $bits(hce_eng_cmd_t);
  localparam int unsigned RdCmdW = $bits(hce_rd_cmd_t);
  localparam int unsigned MetaW = $bits(hce_rd_meta_t);
  localparam int unsigned OutW = $bits(hce_out_word_t);
  localparam int unsigned ReqW = $bits(hce_csr_req_t);
  localparam int unsigned RspW = $bits(hce_csr_rsp_t);
  localparam int unsigned RasW = $bits(hce_ras_evt_t);
  // With MASKED_KECCAK each entry also carries the operation's key share 1.
  localparam int unsigned KeyOpW = $bits(hce_key_load_t);
  localparam int unsigned KeyW = KeyOpW + (MASKED_KECCAK ? KEY_W : 0);

  // Jobs arrive at most one per few hundred cycles per core; four entries cover the
  // synchronizer round trip so that back-to-back launches are not throttled.
  localparam int unsigned CmdDepth = 4;
  localparam int unsigned RdCmdDepth = 4;
  // One word per cycle of the slower clock needs eight entries at any clock ratio.
  localparam int unsigned RdDataDepth = 8;
  localparam int unsigned OutDepth = 8;
  localparam int unsigned RasDepth = 4;
  // Key operations come one at a time from software or the key manager; the smallest FIFO
  // (four entries) keeps the fewest key copies in flight.
  localparam int unsigned KeyDepth = 4;

  // ---------------------------------------------------------------------------------------------
  // a -> e
  // ---------------------------------------------------------------------------------------------
  logic [CmdW-1:0] e_cmd_bits;

  hce_async_fifo #(
      .WIDTH(CmdW),
      .DEPTH(CmdDepth)
  ) u_cmd_fifo (
      .wr_clk_i  (aclk_i),
      .wr_rst_ni (arst_ni),
      .wr_valid_i(a_cmd_valid_i),
      .wr_ready_o(a_cmd_ready_o),
      .wr_data_i (a_cmd_i),
      .rd_clk_i  (eclk_i),
      .rd_rst_ni (erst_ni),
      .rd_valid_o(e_cmd_valid_o),
      .rd_ready_i(e_cmd_ready_i),
      .rd_data_o (e_cmd_bits)
  );

  assign e_cmd_o = hce_eng_cmd_t'(e_cmd_bits);

  for (genvar s = 0; s < NumStreams; s++) begin : gen_rd_stream
    logic [MetaW+AXI_DATA_W-1:0] e_bits;

    hce_async_fifo #(
        .WIDTH(MetaW + AXI_DATA_W),
        .DEPTH(RdDataDepth)
    ) u_rd_fifo (
        .wr_clk_i  (aclk_i),
        .wr_rst_ni (arst_ni),
        .wr_valid_i(a_rd_valid_i[s]),
        .wr_ready_o(a_rd_ready_o[s]),
        .wr_data_i ({a_rd_meta_i[s], a_rd_data_i[s]}),
        .rd_clk_i  (eclk_i),
        .rd_rst_ni (erst_ni),
        .rd_valid_o(e_rd_valid_o[s]),
        .rd_ready_i(e_rd_ready_i[s]),
        .rd_data_o (e_bits)
    );

    assign e_rd_meta_o[s] = hce_rd_meta_t'(e_bits[MetaW+AXI_DATA_W-1:AXI_DATA_W]);
    assign e_rd_data_o[s] = e_bits[AXI_DATA_W-1:0];
  end

  logic [ReqW-1:0] e_csr_req_bits;

  hce_req_ack_sync #(
      .WIDTH(ReqW)
  ) u_csr_req_sync (
      .src_clk_i  (aclk_i),
      .src_rst_ni (arst_ni),
      .src_valid_i(a_csr_req_valid_i),
      .src_ready_o(a_csr_req_ready_o),
      .src_data_i (a_csr_req_i),
      .dst_clk_i  (eclk_i),
      .dst_rst_ni (erst_ni),
      .dst_valid_o(e_csr_req_valid_o),
      .dst_ready_i(e_csr_req_ready_i),
      .dst_data_o (e_csr_req_bits)
  );

  assign e_csr_req_o = hce_csr_req_t'(e_csr_req_bits);

  logic [KeyW-1:0] a_key_bits;
  logic [KeyW-1:0] e_key_bits;

  if (MASKED_KECCAK) begin : gen_key1
    assign a_key_bits = {a_key1_i, a_key_i};
    assign e_key1_o   = e_key_bits[KeyW-1:KeyOpW];
  end else begin : gen_no_key1
    logic unused_key1;

    assign unused_key1 = ^a_key1_i;
    assign a_key_bits  = a_key_i;
    assign e_key1_o    = '0;
  end

  hce_async_fifo #(
      .WIDTH(KeyW),
      .DEPTH(KeyDepth),
      .CLEAR(1'b1)
  ) u_key_fifo (
      .wr_clk_i  (aclk_i),
      .wr_rst_ni (arst_ni),
      .wr_valid_i(a_key_valid_i),
      .wr_ready_o(a_key_ready_o),
      .wr_data_i (a_key_bits),
      .rd_clk_i  (eclk_i),
      .rd_rst_ni (erst_ni),
      .rd_valid_o(e_key_valid_o),
      .rd_ready_i(e_key_ready_i),
      .rd_data_o (e_key_bits)
  );

  assign e_key_o = hce_key_load_t'(e_key_bits[KeyOpW-1:0]);

  // ---------------------------------------------------------------------------------------------
  // e -> a
  // ---------------------------------------------------------------------------------------------
  logic [RdCmdW-1:0] a_rd_cmd_bits;

  hce_async_fifo #(
      .WIDTH(RdCmdW),
      .DEPTH(RdCmdDepth)
  ) u_rd_cmd_fifo (
      .wr_clk_i  (eclk_i),
      .wr_rst_ni (erst_ni),
      .wr_valid_i(e_rd_cmd_valid_i),
      .wr_ready_o(e_rd_cmd_ready_o),
      .wr_data_i (e_rd_cmd_i),
      .rd_clk_i  (aclk_i),
      .rd_rst_ni (arst_ni),
      .rd_valid_o(a_rd_cmd_valid_o),
      .rd_ready_i(a_rd_cmd_ready_i),
      .rd_data_o (a_rd_cmd_bits)
  );

  assign a_rd_cmd_o = hce_rd_cmd_t'(a_rd_cmd_bits);

  logic [OutW-1:0] a_out_bits;

  hce_async_fifo #(
      .WIDTH(OutW),
      .DEPTH(OutDepth)
  ) u_out_fifo (
      .wr_clk_i  (eclk_i),
      .wr_rst_ni (erst_ni),
      .wr_valid_i(e_out_valid_i),
      .wr_ready_o(e_out_ready_o),
      .wr_data_i (e_out_i),
      .rd_clk_i  (aclk_i),
      .rd_rst_ni (arst_ni),
      .rd_valid_o(a_out_valid_o),
      .rd_ready_i(a_out_ready_i),
      .rd_data_o (a_out_bits)
  );

  assign a_out_o = hce_out_word_t'(a_out_bits);

  hce_sync_2ff #(
      .WIDTH(MAX_WINDOW)
  ) u_rew_tgl_sync (
      .clk_i (eclk_i),
      .rst_ni(erst_ni),
      .d_i   (a_rew_tgl_i),
      .q_o   (e_rew_tgl_o)
  );

  // Gray counts (one bit changes per spill BRESP), from flops of the write DMA.
  hce_sync_2ff #(
      .WIDTH(NUM_CORES * SPILL_RET_W)
  ) u_spill_ret_sync (
      .clk_i (eclk_i),
      .rst_ni(erst_ni),
      .d_i   (a_spill_ret_i),
      .q_o   (e_spill_ret_o)
  );

  // Injection enable in each domain. The engine domain takes inj_en_i itself, not the aclk
  // copy, so a falling enable drops the engine's armed injection within its own two cycles;
  // INJ_LOCK is sticky until reset, so its level crosses as it is. Both reset to locked.
  logic       a_inj_en_s;
  logic [1:0] e_inj_s;  // [0] inj_en_i, [1] INJ_LOCK

  hce_sync_2ff #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_a_inj_en_sync (
      .clk_i (aclk_i),
      .rst_ni(arst_ni),
      .d_i   (inj_en_i),
      .q_o   (a_inj_en_s)
  );

  hce_sync_2ff #(
      .WIDTH      (2),
      .RESET_VALUE(2'b10)
  ) u_e_inj_sync (
      .clk_i (eclk_i),
      .rst_ni(erst_ni),
      .d_i   ({a_inj_lock_i, inj_en_i}),
      .q_o   (e_inj_s)
  );

  assign a_inj_en_o    = a_inj_en_s;
  assign e_inj_allow_o = e_inj_s[0] && !e_inj_s[1];

  logic [RspW-1:0] a_csr_rsp_bits;

  hce_req_ack_sync #(
      .WIDTH(RspW)
  ) u_csr_rsp_sync (
      .src_clk_i  (eclk_i),
      .src_rst_ni (erst_ni),
      .src_valid_i(e_csr_rsp_valid_i),
      .src_ready_o(e_csr_rsp_ready_o),
      .src_data_i (e_csr_rsp_i),
      .dst_clk_i  (aclk_i),
      .dst_rst_ni (arst_ni),
      .dst_valid_o(a_csr_rsp_valid_o),
      .dst_ready_i(a_csr_rsp_ready_i),
      .dst_data_o (a_csr_rsp_bits)
  );

  assign a_csr_rsp_o = hce_csr_rsp_t'(a_csr_rsp_bits);

  logic [RasW-1:0] a_ras_bits;

  hce_async_fifo #(
      .WIDTH(RasW),
      .DEPTH(RasDepth)
  ) u_ras_fifo (
      .wr_clk_i  (eclk_i),
      .wr_rst_ni (erst_ni),
      .wr_valid_i(e_ras_valid_i),
      .wr_ready_o(e_ras_ready_o),
      .wr_data_i (e_ras_i),
      .rd_clk_i  (aclk_i),
      .rd_rst_ni (arst_ni),
      .rd_valid_o(a_ras_valid_o),
      .rd_ready_i(a_ras_ready_i),
      .rd_data_o (a_ras_bits)
  );

  assign a_ras_o = hce_ras_evt_t'(a_ras_bits);

  // ---------------------------------------------------------------------------------------------
  // Entropy (MASKED_KECCAK). A seed is 26 words and a core asks for one at start-up and every
  // RESEED_PERMS permutations, so eight entries are ample.
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned EntDepth = 8;

  if (MASKED_KECCAK) begin : gen_ent
    logic        a_ent_wr_valid;
    logic        a_ent_wr_ready;
    logic [63:0] a_ent_wr_data;

    if (ENT_W == 32) begin : gen_pair
      logic        lo_valid_q;
      logic [31:0] lo_q;

      // The first word of a pair waits in lo_q; the pair enters the FIFO with the second.
      assign a_ent_wr_valid = a_ent_valid_i && lo_valid_q;
      assign a_ent_wr_data  = {a_ent_data_i[31:0], lo_q};
      assign a_ent_ready_o  = !lo_valid_q || a_ent_wr_ready;

      always_ff @(posedge aclk_i or negedge arst_ni) begin
        if (!arst_ni) begin
          lo_valid_q <= 1'b0;
        end else if (a_ent_valid_i && a_ent_ready_o) begin
          lo_valid_q <= !lo_valid_q;
        end
      end

      always_ff @(posedge aclk_i) begin
        if (a_ent_valid_i && !lo_valid_q) begin
          lo_q <= a_ent_data_i[31:0];
        end
      end
    end else begin : gen_wide
      assign a_ent_wr_valid = a_ent_valid_i;
      assign a_ent_wr_data  = 64'(a_ent_data_i);
      assign a_ent_ready_o  = a_ent_wr_ready;
    end

    hce_async_fifo #(
        .WIDTH(64),
        .DEPTH(EntDepth)
    ) u_ent_fifo (
        .wr_clk_i  (aclk_i),
        .wr_rst_ni (arst_ni),
        .wr_valid_i(a_ent_wr_valid),
        .wr_ready_o(a_ent_wr_ready),
        .wr_data_i (a_ent_wr_data),
        .rd_clk_i  (eclk_i),
        .rd_rst_ni (erst_ni),
        .rd_valid_o(e_ent_valid_o),
        .rd_ready_i(e_ent_ready_i),
        .rd_data_o (e_ent_data_o)
    );

    hce_pulse_sync u_ent_evt_sync (
        .src_clk_i  (eclk_i),
        .src_rst_ni (erst_ni),
        .src_pulse_i(e_ent_evt_i),
        .dst_clk_i  (aclk_i),
        .dst_rst_ni (arst_ni),
        .dst_pulse_o(a_ent_evt_o)
    );
  end else begin : gen_no_ent
    logic unused_ent;
    assign unused_ent    = ^{a_ent_valid_i, a_ent_data_i, e_ent_ready_i, e_ent_evt_i};
    assign a_ent_ready_o = 1'b0;
    assign e_ent_valid_o = 1'b0;
    assign e_ent_data_o  = '0;
    assign a_ent_evt_o   = 1'b0;
  end

endmodule
