// hce_ras_evt_arb: engine-domain RAS event collector (eclk).
// Function : keeps every RAS event of the engine and sends it into the RAS event FIFO as
//            hce_ras_evt_t. Sources (NumSrc = 4 * MAX_CORES + 5, fixed numbering): 0..3 the
//            state-bank parity pulses of core c (RAM_STATE_BANK; cores >= NUM_CORES absent),
//            4 the context store's ECC events (RAM_CTX), 5 the context store's scrub reports
//            (RAM_CTX, corr and uncorr clear: a no-job error-log record), 6 the dispatcher's
//            parity-retry events (passed on as they are), 7 the key store's ECC events and 8
//            its scrub reports (RAM_KEY), 9..12 the node-stack ECC events and 13..16 the
//            node-stack scrub reports of core c (RAM_NODE_STACK), 17..20 the midstate parity
//            events of core c (RAM_MIDSTATE); with MASKED_KECCAK 21 and 22 the key store's
//            share-1 ECC events and scrub reports (RAM_KEY). Each source has its own
//            hce_sync_fifo of SRC_DEPTH entries; a round robin among the FIFO heads feeds a skid
//            buffer. A stalled offer keeps its grant, so the word at the skid buffer input is
//            stable until taken. An event that finds its FIFO full is lost and reported on
//            drop_o (counted by the engine registers).
// Latency  : two cycles from a pulse to the FIFO input when the arbiter is free (source FIFO,
//            skid buffer).
// Handshake: the event inputs are pulses without a ready; out_* is valid/ready; drop_o is a
//            pulse per source.
module hce_ras_evt_arb
  import hce_pkg::*;
#(
    parameter int unsigned NUM_CORES = 4,
    parameter int unsigned SRC_DEPTH = 4,
    parameter bit MASKED_KECCAK = 0,  // key share-1 sources
    localparam int unsigned NumSrc = 4 * MAX_CORES + 5 + (MASKED_KECCAK ? 2 : 0)
) (
    input logic clk_i,  // eclk
    input logic rst_ni,  // reset, active low
    // State-bank parity events of the clusters
    input hce_ecc_evt_t [NUM_CORES-1:0] par_evt_i,  // pulse per core
    // Context store
    input hce_ecc_evt_t ctx_evt_i,  // ECC event of a store read
    input logic ctx_scrub_valid_i,  // scrubber found an uncorr word
    input logic [15:0] ctx_scrub_addr_i,  // its RAM word address
    // Dispatcher: a retry after a single-group parity error was issued
    input logic retry_evt_valid_i,  // pulse
    input hce_ras_evt_t retry_evt_i,  // corrected state-bank event
    // Key store
    input hce_ecc_evt_t key_evt_i,  // ECC event of a key RAM read
    input logic key_scrub_valid_i,  // scrubber found an uncorr word
    input logic [15:0] key_scrub_addr_i,  // its RAM word address
    input hce_ecc_evt_t key1_evt_i,  // share 1 (MASKED_KECCAK): ECC event
    input logic key1_scrub_valid_i,  // share 1: scrub report
    input logic [15:0] key1_scrub_addr_i,  // its word address
    // Node stacks of the clusters
    input hce_ecc_evt_t [NUM_CORES-1:0] stack_evt_i,  // ECC event per core
    input logic [NUM_CORES-1:0] stack_scrub_valid_i,  // scrub report per core
    input logic [NUM_CORES-1:0][15:0] stack_scrub_addr_i,  // its word address
    // Midstate parity events of the clusters
    input hce_ecc_evt_t [NUM_CORES-1:0] mid_evt_i,  // pulse per core
    // To the RAS event FIFO
    output logic out_valid_o,  // event offered
    input logic out_ready_i,  // taken
    output hce_ras_evt_t out_o,  // event
    // Events lost at a full source FIFO
    output logic [NumSrc-1:0] drop_o  // pulse per source
);

  if (NUM_CORES < 1 || NUM_CORES > MAX_CORES) begin : gen_err_cores
    $error("hce_ras_evt_arb: NUM_CORES must be 1..4");
  end
  if (SRC_DEPTH < 2 || SRC_DEPTH > 16) begin : gen_err_src_depth
    $error("hce_ras_evt_arb: SRC_DEPTH must be 2..16");
  end

  localparam int unsigned EvtW = $bits(hce_ras_evt_t);
  localparam int unsigned SrcCtx = MAX_CORES;
  localparam int unsigned SrcCtxScrub = MAX_CORES + 1;
  localparam int unsigned SrcRetry = MAX_CORES + 2;
  localparam int unsigned SrcKey = MAX_CORES + 3;
  localparam int unsigned SrcKeyScrub = MAX_CORES + 4;
  localparam int unsigned SrcStack = MAX_CORES + 5;
  localparam int unsigned SrcStackScrub = 2 * MAX_CORES + 5;
  localparam int unsigned SrcMid = 3 * MAX_CORES + 5;
  // Share-1 sources exist with MASKED_KECCAK only (the indexes stay in range without it).
  localparam int unsigned SrcKey1 = MASKED_KECCAK ? 4 * MAX_CORES + 5 : 0;
  localparam int unsigned SrcKey1Scrub = MASKED_KECCAK ? 4 * MAX_CORES + 6 : 0;
  localparam int unsigned IdxW = $clog2(NumSrc);

  logic         [NumSrc-1:0] src_push;
  hce_ras_evt_t [NumSrc-1:0] src_evt;
  logic         [NumSrc-1:0] src_in_ready;
  logic         [NumSrc-1:0] head_valid;
  logic         [NumSrc-1:0] head_pop;
  hce_ras_evt_t [NumSrc-1:0] head_evt;
  logic                      mux_valid;
  hce_ras_evt_t              mux_evt;
  logic                      skid_ready;

  // ---------------------------------------------------------------------------------------------
  // Source words
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    src_push = '0;
    src_evt  = '0;
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      src_push[c]     = par_evt_i[c].corr || par_evt_i[c].uncorr;
      src_evt[c].ram  = RAM_STATE_BANK;
      src_evt[c].core = CORE_ID_W'(c);
      src_evt[c].evt  = par_evt_i[c];
    end
    src_push[SrcCtx] = ctx_evt_i.corr || ctx_evt_i.uncorr;
    src_evt[SrcCtx].ram = RAM_CTX;
    src_evt[SrcCtx].evt = ctx_evt_i;
    // A scrub report carries neither corr nor uncorr: the store's read event counted the word.
    src_push[SrcCtxScrub] = ctx_scrub_valid_i;
    src_evt[SrcCtxScrub].ram = RAM_CTX;
    src_evt[SrcCtxScrub].evt.addr = ctx_scrub_addr_i;
    // A retry event is counted, never a scrub report: push it only with a flag set.
    src_push[SrcRetry] = retry_evt_valid_i && (retry_evt_i.evt.corr || retry_evt_i.evt.uncorr);
    src_evt[SrcRetry] = retry_evt_i;
    src_push[SrcKey] = key_evt_i.corr || key_evt_i.uncorr;
    src_evt[SrcKey].ram = RAM_KEY;
    src_evt[SrcKey].evt = key_evt_i;
    src_push[SrcKeyScrub] = key_scrub_valid_i;
    src_evt[SrcKeyScrub].ram = RAM_KEY;
    src_evt[SrcKeyScrub].evt.addr = key_scrub_addr_i;
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      src_push[SrcStack+c]              = stack_evt_i[c].corr || stack_evt_i[c].uncorr;
      src_evt[SrcStack+c].ram           = RAM_NODE_STACK;
      src_evt[SrcStack+c].core          = CORE_ID_W'(c);
      src_evt[SrcStack+c].evt           = stack_evt_i[c];
      src_push[SrcStackScrub+c]         = stack_scrub_valid_i[c];
      src_evt[SrcStackScrub+c].ram      = RAM_NODE_STACK;
      src_evt[SrcStackScrub+c].core     = CORE_ID_W'(c);
      src_evt[SrcStackScrub+c].evt.addr = stack_scrub_addr_i[c];
      src_push[SrcMid+c]                = mid_evt_i[c].corr || mid_evt_i[c].uncorr;
      src_evt[SrcMid+c].ram             = RAM_MIDSTATE;
      src_evt[SrcMid+c].core            = CORE_ID_W'(c);
      src_evt[SrcMid+c].evt             = mid_evt_i[c];
    end
    if (MASKED_KECCAK) begin
      src_push[SrcKey1]              = key1_evt_i.corr || key1_evt_i.uncorr;
      src_evt[SrcKey1].ram           = RAM_KEY;
      src_evt[SrcKey1].evt           = key1_evt_i;
      src_push[SrcKey1Scrub]         = key1_scrub_valid_i;
      src_evt[SrcKey1Scrub].ram      = RAM_KEY;
      src_evt[SrcKey1Scrub].evt.addr = key1_scrub_addr_i;
    end
  end

  if (!MASKED_KECCAK) begin : gen_no_key1
    logic unused_key1;

    assign unused_key1 = ^{key1_evt_i, key1_scrub_valid_i, key1_scrub_addr_i};
  end

  // ---------------------------------------------------------------------------------------------
  // One FIFO per source
  // ---------------------------------------------------------------------------------------------
  for (genvar k = 0; k < NumSrc; k++) begin : gen_src
    logic [EvtW-1:0] head_bits;

    hce_sync_fifo #(
        .WIDTH(EvtW),
        .DEPTH(SRC_DEPTH)
    ) u_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (src_push[k]),
        .in_ready_o (src_in_ready[k]),
        .in_data_i  (src_evt[k]),
        .out_valid_o(head_valid[k]),
        .out_ready_i(head_pop[k]),
        .out_data_o (head_bits),
        .count_o    ()
    );

    assign head_evt[k] = hce_ras_evt_t'(head_bits);
    assign drop_o[k]   = src_push[k] && !src_in_ready[k];
  end

  // ---------------------------------------------------------------------------------------------
  // Round robin among the FIFO heads
  // ---------------------------------------------------------------------------------------------
  logic [NumSrc-1:0] rr_req;
  logic [NumSrc-1:0] arb_gnt;
  logic [  IdxW-1:0] arb_idx;
  logic [NumSrc-1:0] hold_gnt_q;  // grant of a stalled offer, else zero

  // While an offer is stalled only its source requests, so the arbiter's own grant is the held
  // one and its priority moves past that source when the offer is taken.
  assign rr_req = (|hold_gnt_q) ? (head_valid & hold_gnt_q) : head_valid;

  hce_rr_arb #(
      .N(NumSrc)
  ) u_rr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (rr_req),
      .accept_i (mux_valid && skid_ready),
      .gnt_o    (arb_gnt),
      .gnt_idx_o(arb_idx)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_gnt_q <= '0;
    end else begin
      hold_gnt_q <= (mux_valid && !skid_ready) ? arb_gnt : '0;
    end
  end

  assign mux_valid = |arb_gnt;
  assign head_pop  = arb_gnt & {NumSrc{skid_ready}};
  assign mux_evt   = head_evt[arb_idx];

  logic [EvtW-1:0] out_bits;

  hce_skid_buf #(
      .WIDTH(EvtW)
  ) u_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (mux_valid),
      .in_ready_o (skid_ready),
      .in_data_i  (mux_evt),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_bits)
  );

  assign out_o = hce_ras_evt_t'(out_bits);

endmodule
