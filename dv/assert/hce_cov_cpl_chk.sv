// hce_cov_cpl_chk: test-plan cover points seen at the completion writer (cover properties, bound
// into hce_cplw; make coverage reads their counts, --coverage-user).
// Function : each cover property is named after its point of doc/testplan.rst (NAME, or
//            NAME__part). Events: a completion released (its status, queue, job or direct
//            completion, written or not), a record taken for writing (its phase, SQ index),
//            records in flight per queue, a failed record write, an error-log record.
// Latency  : sampled at the rising edge of clk_i (aclk); disabled in reset.
// Handshake: observes only.
// The checker reads only the fields its points need.
/* verilator lint_off UNUSEDSIGNAL */
module hce_cov_cpl_chk
  import hce_pkg::*;
#(
    parameter  int unsigned NUM_QUEUES = 8,
    localparam int unsigned QIDX_W     = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1
) (
    input logic                     clk_i,          // aclk
    input logic                     rst_ni,         // reset, active low
    input logic                     ev_fire_i,      // completion released
    input logic        [QIDX_W-1:0] ev_queue_i,     // its queue
    input hce_status_e              ev_status_i,    // its status
    input logic                     ev_is_job_i,    // a job's (not a direct completion)
    input logic                     ev_written_i,   // its record is in memory
    input logic                     take_i,         // record AW taken
    input logic        [QIDX_W-1:0] take_queue_i,   // its queue
    input logic                     take_phase_i,   // the record's phase bit
    input logic        [      15:0] take_sq_idx_i,  // its SQ index
    input logic                     b_fire_i,       // BRESP taken
    input logic        [QIDX_W-1:0] b_queue_i,      // its queue
    input logic                     b_err_i,        // SLVERR or DECERR
    input logic                     err_rec_i       // error-log record taken
);

  logic                  st_ok;
  logic                  rel;
  logic [          15:0] last_sq_q                                                [NUM_QUEUES];
  logic [NUM_QUEUES-1:0] seen_q;
  logic [NUM_QUEUES-1:0] err_seen_q;  // a non-OK completion since the last OK one
  logic [          15:0] since_err_q;  // cycles since the last non-OK completion
  logic [    QIDX_W-1:0] err_queue_q;
  logic [           2:0] infl_q                                                   [NUM_QUEUES];
  logic                  infl2;
  logic                  infl4;
  logic                  ooo;
  logic [          15:0] since_dc_q;
  logic [    QIDX_W-1:0] dc_queue_q;

  assign st_ok = (ev_status_i == ST_OK);
  assign rel = ev_fire_i && ev_written_i;
  assign ooo = take_i && seen_q[take_queue_i] && (take_sq_idx_i != last_sq_q[take_queue_i] + 1'b1);

  always_comb begin
    infl2 = 1'b0;
    infl4 = 1'b0;
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      infl2 = infl2 || (infl_q[q] >= 3'd2);
      infl4 = infl4 || (infl_q[q] >= 3'd4);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q      <= '0;
      err_seen_q  <= '0;
      since_err_q <= 16'hFFFF;
      err_queue_q <= '0;
      since_dc_q  <= 16'hFFFF;
      dc_queue_q  <= '0;
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        last_sq_q[q] <= '0;
        infl_q[q]    <= '0;
      end
    end else begin
      if (take_i) begin
        seen_q[take_queue_i]    <= 1'b1;
        last_sq_q[take_queue_i] <= take_sq_idx_i;
      end
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        infl_q[q] <= infl_q[q] + 3'(take_i && take_queue_i == QIDX_W'(q)) -
            3'(b_fire_i && b_queue_i == QIDX_W'(q));
      end
      if (since_err_q != 16'hFFFF) begin
        since_err_q <= since_err_q + 1'b1;
      end
      if (since_dc_q != 16'hFFFF) begin
        since_dc_q <= since_dc_q + 1'b1;
      end
      if (ev_fire_i && !st_ok) begin
        err_seen_q[ev_queue_i] <= 1'b1;
        since_err_q            <= '0;
        err_queue_q            <= ev_queue_i;
      end else if (ev_fire_i) begin
        err_seen_q[ev_queue_i] <= 1'b0;
      end
      if (ev_fire_i && !ev_is_job_i) begin
        since_dc_q <= '0;
        dc_queue_q <= ev_queue_i;
      end
    end
  end

  `define HCE_COV(name, expr) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (expr));

  `HCE_COV(UC1_DIGEST_CROSS_CHECK, rel && ev_is_job_i && st_ok)
  `HCE_COV(Q_RING_WRAP_PHASE, take_i && !take_phase_i)
  `HCE_COV(Q_OUT_OF_ORDER_COMPLETION, ooo)
  `HCE_COV(Q_ABORT__RECORD, rel && ev_status_i == ST_ABORTED)
  `HCE_COV(Q_DESC_INVALID, rel && !ev_is_job_i && ev_status_i == ST_DESC_INVALID)
  `HCE_COV(Q_UNSUPPORTED__KEY_EMPTY, rel && ev_status_i == ST_KEY_EMPTY)
  `HCE_COV(Q_UNSUPPORTED__CTX_INVALID, rel && ev_status_i == ST_CTX_INVALID)
  `HCE_COV(RAS_STACK_ECC, rel && ev_status_i == ST_STACK_ECC)
  `HCE_COV(UC3_KEY_POLICY_EMPTY__POLICY, rel && ev_status_i == ST_KEY_POLICY)
  `HCE_COV(UC3_KEY_POLICY_EMPTY__EMPTY, rel && ev_status_i == ST_KEY_EMPTY)
  `HCE_COV(UC3_ZEROIZE_MID_JOB, rel && ev_status_i == ST_KEY_ZEROIZED)
  `HCE_COV(UC3_KEY_ECC, rel && ev_status_i == ST_KEY_ECC)
  `HCE_COV(UC5_DOUBLE_BIT_PER_RAM__RD_BUF, rel && ev_status_i == ST_DATA_ECC)
  `HCE_COV(UC5_DOUBLE_BIT_PER_RAM__DESC_BUF, rel && ev_status_i == ST_DESC_ECC)
  `HCE_COV(UC5_DOUBLE_BIT_PER_RAM__CTX, rel && ev_status_i == ST_CTX_ECC)
  `HCE_COV(UC5_DOUBLE_BIT_PER_RAM__KEY, rel && ev_status_i == ST_KEY_ECC)
  `HCE_COV(UC5_DOUBLE_BIT_PER_RAM__STACK, rel && ev_status_i == ST_STACK_ECC)
  `HCE_COV(UC5_DOUBLE_BIT_PER_RAM__STATE_BANK, rel && ev_status_i == ST_STATE_PARITY)
  `HCE_COV(UC5_AXI_DESC_READ_ERROR, rel && ev_status_i == ST_DESC_BUS)
  `HCE_COV(UC5_AXI_DATA_READ_ERROR, rel && ev_status_i == ST_DATA_BUS)
  `HCE_COV(UC5_AXI_WRITE_ERROR, rel && ev_is_job_i && ev_status_i == ST_WRITE_BUS)
  `HCE_COV(UC5_OTHER_QUEUES_UNAFFECTED,
           rel && st_ok && since_err_q < 16'd2000 && ev_queue_i != err_queue_q)
  `HCE_COV(UC5_ERROR_LOG, err_rec_i)
  `HCE_COV(UC5_CONTINUE_POLICY, rel && st_ok && err_seen_q[ev_queue_i])
  `HCE_COV(UC5_RECORD_WRITE_ERROR, b_fire_i && b_err_i)
  `HCE_COV(CC_ZEROIZE_RACES_QUEUED_JOB__QUEUED, rel && ev_status_i == ST_KEY_EMPTY)
  `HCE_COV(CC_ZEROIZE_RACES_QUEUED_JOB__MID_JOB, rel && ev_status_i == ST_KEY_ZEROIZED)
  `HCE_COV(CC_DOUBLE_BIT_CTX_BEFORE_RESTORE, rel && ev_status_i == ST_CTX_ECC)
  `HCE_COV(Q_CQ_RATE__TWO_IN_FLIGHT, infl2)
  `HCE_COV(Q_CQ_RATE__FOUR_IN_FLIGHT, infl4)
  `HCE_COV(Q_WRR_WORK_CONSERVING,
           rel && !ev_is_job_i && since_dc_q < 16'd50 && ev_queue_i != dc_queue_q)
  `HCE_COV(Q_STATUS_DIRECT__DIRECT, rel && !ev_is_job_i)

  `undef HCE_COV

endmodule
/* verilator lint_on UNUSEDSIGNAL */
