// hce_qm_queue: state of one queue in the queue manager.
// Function : SQ head (next SQ index handed to the launch stage), CQ head copy,
//            HALT state, abort state, CQ reservation count, jobs in flight, and the
//            arbitration request. A queue requests a launch slot when it is enabled, has a
//            buffered head descriptor and a free CQ reservation, and either is aborting (every
//            descriptor up to the tail seen at the abort completes ABORTED) or the engine is
//            enabled, the queue is not halted and a FENCE head has no earlier record pending.
//            Reservation: records pending (granted, record not yet written) + records in the
//            CQ (cq_tail - cq_head) stay below the CQ entries - 1. While enable is low and no
//            descriptor read is outstanding the queue's ring state is reset (SQ head 0).
// Latency  : request from registered state; the CQ room flags are registered and a grant in
//            the last cycle is charged against them (room for two), so back-to-back grants of
//            one queue are exact. Pulses take effect at the next clock edge.
// Handshake: none (pulse inputs).
module hce_qm_queue
  import hce_pkg::*;
(
    input  logic                       clk_i,          // clock
    input  logic                       rst_ni,         // asynchronous reset, active low
    // Configuration and commands from the CSR block
    input  hce_qcfg_t                  qcfg_i,         // ring configuration
    input  logic                       eng_enable_i,   // engine enable
    input  logic                       sq_tail_wr_i,   // doorbell (tail read from qcfg_i)
    input  logic                       cq_head_wr_i,   // qcfg_i.cq_head is new
    input  logic                       restart_i,      // leave HALT
    input  logic                       abort_i,        // abort queued descriptors
    // Completion writer
    input  logic                       cw_err_i,       // non-OK record written
    input  logic                       cw_halt_i,      // record write failed
    input  logic                       cw_cpl_done_i,  // one reservation released
    input  logic      [RING_IDX_W-1:0] cq_tail_i,      // CQ tail
    // Fetch and launch
    input  logic                       fetch_busy_i,   // descriptor reads in flight
    input  logic                       head_valid_i,   // head descriptor buffered
    input  logic                       head_fence_i,   // head descriptor has FENCE
    input  logic                       grant_i,        // head descriptor granted this cycle
    input  logic                       desc_err_i,     // direct error completion queued (not abort)
    input  logic                       job_launch_i,   // job of this queue left on job_o
    input  logic                       job_free_i,     // job of this queue freed
    output logic                       req_o,          // arbitration request
    output logic                       fetch_en_o,     // fetch allowed
    output logic      [RING_IDX_W-1:0] fetch_limit_o,  // fetch up to this SQ index
    output logic                       queue_reset_o,  // reset ring state this cycle
    output logic                       aborting_o,     // abort in progress
    // Status
    output logic      [RING_IDX_W-1:0] sq_head_o,      // SQ head
    output logic                       halted_o,       // halted
    output logic      [           7:0] inflight_o,     // jobs in flight
    output logic                       idle_o          // nothing pending
);

  localparam int unsigned RESV_W = RING_IDX_W + 1;
  localparam int unsigned FREE_W = RING_IDX_W + 2;  // signed CQ room

  logic                         en_q;
  logic        [RING_IDX_W-1:0] tail;
  logic        [RING_IDX_W-1:0] cq_head_q;
  logic        [RING_IDX_W-1:0] sq_head_q;
  logic        [RING_IDX_W-1:0] sq_head_d;
  logic                         halted_q;
  logic                         halted_d;
  logic                         aborting_q;
  logic                         aborting_d;
  logic        [RING_IDX_W-1:0] abort_tail_q;
  logic        [    RESV_W-1:0] resv_q;
  logic        [    RESV_W-1:0] resv_d;
  logic        [           7:0] inflight_q;
  logic        [           7:0] inflight_d;
  logic                         room1_q;
  logic                         room2_q;
  logic                         grant_prev_q;
  logic        [RING_IDX_W-1:0] sq_mask;
  logic        [RING_IDX_W-1:0] cq_mask;
  logic        [RING_IDX_W-1:0] cq_used;
  logic signed [    FREE_W-1:0] cq_free;
  logic                         room_ok;
  logic                         fence_ok;
  logic                         abort_done;
  logic                         abort_start;
  logic                         halt_set;

  function automatic logic [RING_IDX_W-1:0] ring_mask(logic [3:0] log2);
    return (log2 >= 4'(RING_LOG2_MAX)) ? '1 : RING_IDX_W'((1 << log2) - 1);
  endfunction

  assign sq_mask       = ring_mask(qcfg_i.sq_log2);
  assign cq_mask       = ring_mask(qcfg_i.cq_log2);
  assign queue_reset_o = !en_q && !fetch_busy_i;

  // The SQ tail is read straight from its CSR register (a flop), which saves the doorbell a
  // cycle; the fetch registers its request from it. The doorbell pulse itself is not needed:
  // the tail only moves forward while the queue is enabled, so a request computed from an
  // older tail is smaller, never wrong.
  assign tail          = qcfg_i.sq_tail & sq_mask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      en_q      <= 1'b0;
      cq_head_q <= '0;
    end else begin
      en_q <= qcfg_i.enable;
      // While the queue is held in reset the copy follows the register, so a queue enabled
      // again starts from the value software wrote while it was disabled.
      if (cq_head_wr_i || queue_reset_o) begin
        cq_head_q <= qcfg_i.cq_head & cq_mask;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // SQ head, abort and HALT
  // ---------------------------------------------------------------------------------------------
  assign abort_start = abort_i && en_q;
  assign abort_done  = aborting_q && (sq_head_q == abort_tail_q);

  always_comb begin
    sq_head_d = sq_head_q;
    if (queue_reset_o) begin
      sq_head_d = '0;
    end else if (grant_i) begin
      sq_head_d = (sq_head_q + 1'b1) & sq_mask;
    end
  end

  always_comb begin
    aborting_d = aborting_q;
    if (queue_reset_o) begin
      aborting_d = 1'b0;
    end else if (abort_start) begin
      aborting_d = 1'b1;
    end else if (abort_done) begin
      aborting_d = 1'b0;
    end
  end

  // Set wins over restart; a restart during an abort is ignored (the abort ends halted).
  assign halt_set = (cw_err_i && qcfg_i.halt_policy) || cw_halt_i ||
                    (desc_err_i && qcfg_i.halt_policy) || (abort_done && !abort_start);

  always_comb begin
    halted_d = halted_q;
    if (queue_reset_o) begin
      halted_d = 1'b0;
    end else if (halt_set) begin
      halted_d = 1'b1;
    end else if (restart_i && !aborting_q) begin
      halted_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_head_q    <= '0;
      aborting_q   <= 1'b0;
      abort_tail_q <= '0;
      halted_q     <= 1'b0;
    end else begin
      sq_head_q  <= sq_head_d;
      aborting_q <= aborting_d;
      halted_q   <= halted_d;
      if (abort_start) begin
        abort_tail_q <= tail;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // CQ reservation and jobs in flight
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    resv_d = resv_q;
    if (grant_i && !cw_cpl_done_i) begin
      resv_d = resv_q + 1'b1;
    end else if (cw_cpl_done_i && !grant_i) begin
      resv_d = resv_q - 1'b1;
    end
  end

  always_comb begin
    inflight_d = inflight_q;
    if (job_launch_i && !job_free_i) begin
      inflight_d = inflight_q + 1'b1;
    end else if (job_free_i && !job_launch_i) begin
      inflight_d = inflight_q - 1'b1;
    end
  end

  // Room = CQ entries - 1 - records in the CQ - records pending. The completion writer moves
  // its tail no later than the matching cw_cpl_done pulse, so the sum never undercounts.
  assign cq_used = (cq_tail_i - cq_head_q) & cq_mask;
  assign cq_free = $signed({2'b00, cq_mask}) - $signed({2'b00, cq_used}) - $signed({1'b0, resv_q});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resv_q       <= '0;
      inflight_q   <= '0;
      room1_q      <= 1'b0;
      room2_q      <= 1'b0;
      grant_prev_q <= 1'b0;
    end else begin
      resv_q       <= resv_d;
      inflight_q   <= inflight_d;
      room1_q      <= (cq_free > FREE_W'(signed'(0)));
      room2_q      <= (cq_free > FREE_W'(signed'(1)));
      grant_prev_q <= grant_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Arbitration request and fetch control
  // ---------------------------------------------------------------------------------------------
  assign room_ok = grant_prev_q ? room2_q : room1_q;
  assign fence_ok = !head_fence_i || (resv_q == '0);
  assign req_o    = en_q && head_valid_i && room_ok && !queue_reset_o &&
                    (aborting_q || (eng_enable_i && !halted_q && fence_ok));

  assign fetch_en_o = en_q && (eng_enable_i || aborting_q);
  assign fetch_limit_o = aborting_q ? abort_tail_q : tail;

  assign aborting_o = aborting_q;
  assign sq_head_o = sq_head_q;
  assign halted_o = halted_q;
  assign inflight_o = inflight_q;
  assign idle_o = (resv_q == '0) && (inflight_q == '0) && !fetch_busy_i;

endmodule
