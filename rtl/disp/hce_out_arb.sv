// hce_out_arb: output-word arbiter of the engine (eclk).
// Function : grants whole bursts among the clusters' output words and the dispatcher's
//            ST_ABORTED words. A requester keeps the grant until a DATA word with burst_end or
//            a STATUS word transfers, so the words of two jobs never interleave inside a burst;
//            the grant rotates round robin between bursts, past the requester whose burst
//            started (requester NUM_CORES is the dispatcher). A stalled offer also keeps the
//            grant, so the word offered to the output FIFO stays stable until it is taken; the
//            FIFO's storage registers the granted word and its ready is a flop. Each STATUS
//            word that passes is reported with its job id, status and detail: the dispatcher
//            frees the job's entry (or, on ST_RETRY, runs the job again). Retry hold: from
//            its ST_RETRY word on, a job's DATA words are not granted until the write DMA has
//            every BRESP of the first attempt (its rewind-done toggle rew_tgl_i[job] changes),
//            so the retry's words wait in their cluster and other requesters' words pass.
//            VERIFY: the words of verified jobs go to compare channels (hce_vfy_route), which
//            are further requesters after the dispatcher (index NUM_CORES + 1 + k). Spill
//            credit: a cluster whose offered word is a spill header does not request while
//            SPILL_CREDITS of its spill bursts wait for their BRESP (spill_ret_gray_i).
// Latency  : combinational into the output FIFO; one word per cycle; done_* one cycle after
//            the STATUS word is taken.
// Handshake: cl_*, sts_* and out_* are valid/ready; a locked requester may drop valid between
//            the words of its burst (nobody else is granted meanwhile); done_* is a pulse.
module hce_out_arb
  import hce_pkg::*;
  import hce_disp_pkg::*;
#(
    parameter int unsigned NUM_CORES = 4,
    parameter bit          VERIFY    = 0   // compare channels of verified jobs
) (
    input logic clk_i,
    input logic rst_ni,
    // Output words of the clusters
    input logic [NUM_CORES-1:0] cl_valid_i,
    output logic [NUM_CORES-1:0] cl_ready_o,
    input hce_out_word_t [NUM_CORES-1:0] cl_word_i,
    // ST_ABORTED words of the dispatcher
    input logic sts_valid_i,
    output logic sts_ready_o,
    input hce_out_word_t sts_i,
    // To the output FIFO
    output logic out_valid_o,
    input logic out_ready_i,
    output hce_out_word_t out_o,
    // Rewind-done toggles of the write DMA per job id (synchronized to clk_i)
    input logic [MAX_WINDOW-1:0] rew_tgl_i,
    // Spill BRESPs of the write DMA per core, Gray count (synchronized to clk_i)
    input logic [NUM_CORES-1:0][SPILL_RET_W-1:0] spill_ret_gray_i,
    // A STATUS word has passed the arbiter
    output logic done_valid_o,
    output hce_done_t done_o,
    // Compare channels of verified jobs (VERIFY; inputs tied off and outputs zero otherwise)
    input logic vfy_alloc_valid_i,  // allocate a channel
    input hce_vfy_alloc_t vfy_alloc_i,
    output logic [NUM_CORES-1:0] vfy_busy_o,  // channel k allocated
    output logic [NUM_CORES-1:0][LANES-1:0] vfy_hold_o,  // lane starts no burst
    output logic [NUM_CORES-1:0][LANES-1:0] vfy_kill_o,  // end the lane's job
    output logic [NUM_CORES-1:0] vfy_fault_valid_o,  // channel k's job ends ST_FAULT
    output hce_vfy_fault_t [NUM_CORES-1:0] vfy_fault_o
);

  if (NUM_CORES < 1 || NUM_CORES > MAX_CORES) begin : gen_err_cores
    $error("hce_out_arb: NUM_CORES must be 1..4");
  end
  if (SPILL_CREDITS >= (1 << SPILL_RET_W)) begin : gen_err_credits
    $error("hce_out_arb: SPILL_CREDITS must be below 2 ** SPILL_RET_W");
  end

  localparam int unsigned NumCh = VERIFY ? NUM_CORES : 0;  // compare channels
  localparam int unsigned NumReq = NUM_CORES + 1 + NumCh;
  localparam int unsigned ReqIdxW = $clog2(NumReq);

  logic          [    NumReq-1:0] req;
  hce_out_word_t [    NumReq-1:0] req_word;
  logic          [    NumReq-1:0] rr_req;
  logic          [    NumReq-1:0] arb_gnt;
  logic          [   ReqIdxW-1:0] arb_idx;
  logic          [    NumReq-1:0] lock_gnt_q;  // the grant is frozen on this requester, else zero
  logic                           in_burst_q;  // words of a burst have passed, its end has not
  logic                           mux_valid;
  hce_out_word_t                  mux_word;
  logic                           fifo_ready;
  logic                           xfer;
  logic                           burst_done;

  // ---------------------------------------------------------------------------------------------
  // Retry hold. rew_wait_q[j] is set when job j's ST_RETRY word is taken and cleared when its
  // rewind-done toggle changes; the write DMA toggles once per ST_RETRY, after it has taken
  // that word (the output FIFO delivers it first), so the toggle of this rewind is never seen
  // before the word has passed. A cluster whose offered word is a DATA word of a waiting job does
  // not request; its STATUS words and every other requester are unaffected.
  // ---------------------------------------------------------------------------------------------
  logic          [MAX_WINDOW-1:0] rew_wait_q;
  logic          [MAX_WINDOW-1:0] rew_seen_q;  // last rewind-done toggle values seen
  logic          [ NUM_CORES-1:0] cl_held;
  logic                           retry_take;

  assign retry_take = xfer && (mux_word.kind == OUT_STATUS) && (mux_word.status == ST_RETRY);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rew_wait_q <= '0;
      rew_seen_q <= '0;
    end else begin
      rew_seen_q <= rew_tgl_i;
      for (int j = 0; j < MAX_WINDOW; j++) begin
        if (retry_take && (mux_word.job_id == JOB_ID_W'(j))) begin
          rew_wait_q[j] <= 1'b1;
        end else if (rew_tgl_i[j] != rew_seen_q[j]) begin
          rew_wait_q[j] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Spill credit. spill_sent_q[c] counts core c's spill bursts whose header word has passed
  // (wrapping at 2 ** SPILL_RET_W); the write DMA's Gray count of their BRESPs comes through a
  // two-flop synchronizer, so it lags and never runs ahead: sent - returned is at least the
  // number of bursts still waiting, and at most SPILL_CREDITS (the hold below), which is below
  // the wrap. A core at its credits offers its next spill header without requesting; the
  // header word is the first of a burst, so no grant is locked on it, and the other requesters
  // and the core's own STATUS and data words go on.
  // ---------------------------------------------------------------------------------------------
  logic [NUM_CORES-1:0][SPILL_RET_W-1:0] spill_sent_q;
  logic [NUM_CORES-1:0][SPILL_RET_W-1:0] spill_ret_bin;
  logic [NUM_CORES-1:0][SPILL_RET_W-1:0] spill_owed;
  logic [NUM_CORES-1:0]                  spill_full;
  logic [NUM_CORES-1:0]                  spill_hdr_take;

  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_spill_cred
    always_comb begin
      spill_ret_bin[c][SPILL_RET_W-1] = spill_ret_gray_i[c][SPILL_RET_W-1];
      for (int b = SPILL_RET_W - 2; b >= 0; b--) begin
        spill_ret_bin[c][b] = spill_ret_bin[c][b+1] ^ spill_ret_gray_i[c][b];
      end
    end
    assign spill_owed[c] = spill_sent_q[c] - spill_ret_bin[c];
    assign spill_full[c] = (spill_owed[c] >= SPILL_RET_W'(SPILL_CREDITS));
    assign spill_hdr_take[c] = xfer && arb_gnt[c] && cl_word_i[c].spill_hdr;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        spill_sent_q[c] <= '0;
      end else if (spill_hdr_take[c]) begin
        spill_sent_q[c] <= spill_sent_q[c] + 1'b1;
      end
    end
  end

  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_held
    assign cl_held[c] = ((cl_word_i[c].kind == OUT_DATA) && rew_wait_q[cl_word_i[c].job_id]) ||
        ((cl_word_i[c].kind == OUT_DATA) && cl_word_i[c].spill_hdr && spill_full[c]);
  end

  // ---------------------------------------------------------------------------------------------
  // Compare channels (VERIFY). A cluster word of a verified job goes to its channel and not to
  // the arbiter; the channel's matched words request like any requester, held like a cluster's
  // words while their job waits for a rewind.
  // ---------------------------------------------------------------------------------------------
  logic [NUM_CORES-1:0] cl_route_ready;

  if (VERIFY) begin : gen_vfy
    logic          [NUM_CORES-1:0] cl_route;
    logic          [NUM_CORES-1:0] ch_valid;
    logic          [NUM_CORES-1:0] ch_ready;
    hce_out_word_t [NUM_CORES-1:0] ch_word;
    logic          [NUM_CORES-1:0] ch_held;

    hce_vfy_route #(
        .NUM_CORES(NUM_CORES),
        .NUM_CH   (NUM_CORES)
    ) u_route (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .cl_valid_i      (cl_valid_i),
        .cl_word_i       (cl_word_i),
        .cl_route_o      (cl_route),
        .cl_route_ready_o(cl_route_ready),
        .alloc_valid_i   (vfy_alloc_valid_i),
        .alloc_i         (vfy_alloc_i),
        .busy_o          (vfy_busy_o),
        .hold_o          (vfy_hold_o),
        .kill_o          (vfy_kill_o),
        .ch_valid_o      (ch_valid),
        .ch_ready_i      (ch_ready),
        .ch_word_o       (ch_word),
        .fault_valid_o   (vfy_fault_valid_o),
        .fault_o         (vfy_fault_o)
    );

    for (genvar k = 0; k < NUM_CORES; k++) begin : gen_ch_held
      assign ch_held[k] = (ch_word[k].kind == OUT_DATA) && rew_wait_q[ch_word[k].job_id];
    end

    assign req      = {ch_valid & ~ch_held, sts_valid_i, cl_valid_i & ~cl_held & ~cl_route};
    assign req_word = {ch_word, sts_i, cl_word_i};
    assign ch_ready = arb_gnt[NumReq-1:NUM_CORES+1] & {NUM_CORES{fifo_ready}};
  end else begin : gen_no_vfy
    logic unused_vfy;
    assign unused_vfy        = ^{vfy_alloc_valid_i, vfy_alloc_i};
    assign cl_route_ready    = '0;
    assign vfy_busy_o        = '0;
    assign vfy_hold_o        = '0;
    assign vfy_kill_o        = '0;
    assign vfy_fault_valid_o = '0;
    assign vfy_fault_o       = '0;
    assign req               = {sts_valid_i, cl_valid_i & ~cl_held};
    assign req_word          = {sts_i, cl_word_i};
  end

  // While the grant is frozen only the locked requester reaches the arbiter, so the arbiter's
  // grant is the locked one; the rotating priority moves past the requester whose burst starts
  // (its first word is taken).
  assign rr_req = (|lock_gnt_q) ? (req & lock_gnt_q) : req;

  hce_rr_arb #(
      .N(NumReq)
  ) u_rr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (rr_req),
      .accept_i (xfer && !in_burst_q),
      .gnt_o    (arb_gnt),
      .gnt_idx_o(arb_idx)
  );

  assign mux_valid   = |arb_gnt;
  assign mux_word    = req_word[arb_idx];
  assign xfer        = mux_valid && fifo_ready;
  assign burst_done  = (mux_word.kind == OUT_STATUS) || mux_word.burst_end;

  assign cl_ready_o  = (arb_gnt[NUM_CORES-1:0] & {NUM_CORES{fifo_ready}}) | cl_route_ready;
  assign sts_ready_o = arb_gnt[NUM_CORES] && fifo_ready;

  // The grant is frozen inside a burst and while an offered word waits for the output FIFO. A
  // stalled requester that drops its valid outside a burst releases the grant.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_gnt_q <= '0;
      in_burst_q <= 1'b0;
    end else if (xfer) begin
      lock_gnt_q <= burst_done ? '0 : arb_gnt;
      in_burst_q <= !burst_done;
    end else if (mux_valid) begin
      lock_gnt_q <= arb_gnt;
    end else if (!in_burst_q) begin
      lock_gnt_q <= '0;
    end
  end

  assign fifo_ready  = out_ready_i;
  assign out_valid_o = mux_valid;
  assign out_o       = mux_word;

  logic      done_valid_q;
  hce_done_t done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
    end else begin
      done_valid_q <= xfer && (mux_word.kind == OUT_STATUS);
    end
  end

  always_ff @(posedge clk_i) begin
    if (xfer && (mux_word.kind == OUT_STATUS)) begin
      done_q.job_id <= mux_word.job_id;
      done_q.status <= mux_word.status;
      done_q.detail <= mux_word.detail;
    end
  end

  assign done_valid_o = done_valid_q;
  assign done_o       = done_q;

endmodule
