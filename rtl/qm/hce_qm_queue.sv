// hce_qm_queue: state of one queue in the queue manager.
// Function : SQ head (next SQ index to leave the queue manager, reported to software), grant
//            pointer (next SQ index to grant), CQ head copy, HALT, abort, CQ reservation,
//            completions outstanding, the queue's launch-stage entries, the arbitration request.
//            A queue requests when it is enabled, has a buffered head descriptor and a free CQ
//            reservation, no prefetch flush or ring reset is pending, and either it is aborting
//            or the engine is enabled, the queue is not halted and a FENCE head has no earlier
//            record pending. Launch-stage marks: an abort marks the queue's granted, not yet
//            offered entries to complete ABORTED; an error halt or a disable marks them to be
//            dropped, and once they have left the SQ head is where the grant pointer resumes,
//            the prefetched descriptors are discarded and fetched again from there.
//            Reservation: records pending + records in the CQ (CQ_HEAD may pass the tail by
//            records not yet acknowledged) stay below the CQ entries - 1. Ring reset: pending
//            from a disable until no descriptor read is outstanding and the launch stage holds
//            nothing of the queue (then done, also if the enable is set again before).
// Latency  : request from registered state; the CQ room flags are registered and a grant in
//            the last cycle is charged against them (room for two), so back-to-back grants of
//            one queue are exact. Pulses and pops take effect at the next clock edge.
// Handshake: none (pulse inputs).
module hce_qm_queue
  import hce_pkg::*;
#(
    parameter int unsigned STAGE_DEPTH = 4,  // launch-stage entries (launch credits)
    localparam int unsigned STAGE_W = $clog2(STAGE_DEPTH + 1)
) (
    input  logic                       clk_i,              // clock
    input  logic                       rst_ni,             // asynchronous reset, active low
    // Configuration and commands from the CSR block
    input  hce_qcfg_t                  qcfg_i,             // ring configuration
    input  logic                       eng_enable_i,       // engine enable
    input  logic                       cq_head_wr_i,       // qcfg_i.cq_head is new
    input  logic                       restart_i,          // leave HALT
    input  logic                       abort_i,            // abort queued descriptors
    // Completion writer
    input  logic                       cw_err_i,           // non-OK record written
    input  logic                       cw_halt_i,          // record write failed
    input  logic                       cw_cpl_done_i,      // one reservation released
    input  logic      [RING_IDX_W-1:0] cq_tail_i,          // CQ tail
    // Fetch
    input  logic                       fetch_busy_i,       // descriptor reads in flight
    input  logic                       head_valid_i,       // head descriptor buffered
    input  logic                       head_fence_i,       // head descriptor has FENCE
    output logic                       fetch_en_o,         // fetch allowed
    output logic      [RING_IDX_W-1:0] fetch_limit_o,      // fetch up to this SQ index
    output logic                       fetch_reset_o,      // reset the prefetch state
    output logic      [RING_IDX_W-1:0] fetch_reset_ptr_o,  // fetch pointer after the reset
    // Launch stage
    input  logic                       grant_i,            // head descriptor granted
    input  logic                       pop_i,              // an entry of the queue left
    input  logic                       pop_counted_i,      // it was granted while not aborting
    input  logic                       pop_conv_i,         // it took an abort mark (ABORTED)
    input  logic                       pop_drop_i,         // it took a drop mark (no output)
    input  logic                       lock_plain_i,       // counted entry offered, unmarked
    input  logic                       desc_err_i,         // direct error completion handed on
    output logic                       req_o,              // arbitration request
    output logic      [RING_IDX_W-1:0] grant_ptr_o,        // SQ index of the next grant
    output logic                       aborting_o,         // abort in progress
    output logic                       mark_conv_o,        // next counted entry: ABORTED
    output logic                       mark_drop_o,        // next counted entry: drop
    // Status
    output logic      [RING_IDX_W-1:0] sq_head_o,          // SQ head
    output logic                       halted_o,           // halted
    output logic      [           7:0] inflight_o,         // completions outstanding
    output logic                       idle_o              // nothing pending
);

  localparam int unsigned RESV_W = RING_IDX_W + 1;

  if (STAGE_DEPTH < 1) begin : gen_err_stage
    $error("hce_qm_queue: STAGE_DEPTH must be at least 1");
  end

  typedef logic [STAGE_W-1:0] stage_t;

  logic                    en_q;
  logic   [RING_IDX_W-1:0] tail;
  logic   [RING_IDX_W-1:0] cq_head_q;
  logic   [RING_IDX_W-1:0] sq_head_q;
  logic   [RING_IDX_W-1:0] sq_head_d;
  logic   [RING_IDX_W-1:0] grant_ptr_q;
  logic   [RING_IDX_W-1:0] grant_ptr_d;
  logic                    halted_q;
  logic                    halted_d;
  logic                    aborting_q;
  logic                    aborting_d;
  logic   [RING_IDX_W-1:0] abort_tail_q;
  logic   [    RESV_W-1:0] resv_q;
  logic   [    RESV_W-1:0] resv_d;
  logic   [           7:0] inflight_q;
  logic   [           7:0] inflight_d;
  logic                    left_out;
  logic                    room1_q;
  logic                    room2_q;
  logic                    grant_prev_q;
  logic   [RING_IDX_W-1:0] sq_mask;
  logic   [RING_IDX_W-1:0] cq_mask;
  logic   [RING_IDX_W-1:0] cq_sum;  // modulo the largest ring
  logic   [RING_IDX_W-1:0] cq_occ;
  logic   [RING_IDX_W-1:0] cq_free;
  logic                    room_ok;
  logic                    fence_ok;
  logic                    abort_done;
  logic                    abort_start;
  logic                    halt_err;
  logic                    halt_set;
  logic                    disable_start;
  logic                    queue_reset;
  // Launch-stage entries and marks
  stage_t                  stage_q;  // entries of the queue in the launch stage
  stage_t                  stage_d;
  stage_t                  cnt_q;  // of them granted while not aborting (counted)
  stage_t                  cnt_d;
  stage_t                  conv_q;  // oldest counted entries to complete ABORTED
  stage_t                  conv_pop;
  stage_t                  conv_d;
  stage_t                  drop_q;  // counted entries after them to be dropped
  stage_t                  drop_pop;
  stage_t                  drop_d;
  stage_t                  keep;  // counted entries that are neither marked nor offered
  logic                    drop_start;
  logic                    flush_q;  // discard and refetch the prefetched descriptors
  logic                    flush_d;
  logic                    flush_now;
  logic                    reset_pend_q;  // ring reset of a disable not yet done
  logic                    reset_pend_d;

  function automatic logic [RING_IDX_W-1:0] ring_mask(logic [3:0] log2);
    return (log2 >= 4'(RING_LOG2_MAX)) ? '1 : RING_IDX_W'((1 << log2) - 1);
  endfunction

  assign sq_mask     = ring_mask(qcfg_i.sq_log2);
  assign cq_mask     = ring_mask(qcfg_i.cq_log2);
  // A disable's ring reset waits for the queue's descriptor reads and launch-stage entries; it
  // is pending from the disable until it is done, so an enable written back before then does
  // not skip it: the beats of the reads in flight at the disable land in the slots and the
  // reset drops them, and the pending reset holds the fetch and the request meanwhile.
  assign queue_reset = (!en_q || reset_pend_q) && !fetch_busy_i && (stage_q == '0);

  // The SQ tail is read straight from its CSR register (a flop): the tail only moves forward
  // while the queue is enabled, so the doorbell pulse itself is not needed.
  assign tail        = qcfg_i.sq_tail & sq_mask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      en_q      <= 1'b0;
      cq_head_q <= '0;
    end else begin
      en_q <= qcfg_i.enable;
      // While the queue is held in reset the copy follows the register, so a queue enabled
      // again starts from the value software wrote while it was disabled.
      if (cq_head_wr_i || queue_reset) begin
        cq_head_q <= qcfg_i.cq_head & cq_mask;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Launch-stage entries of the queue and their marks. Entries leave in grant order, so the
  // counted ones leave oldest first: an offered, unmarked head (lock_plain_i), then the
  // ABORTED-marked ones, then the dropped ones. An abort marks every counted entry not yet
  // offered; an error halt marks the same set for dropping (none is ABORTED-marked then, as
  // grants stop at the halt). After a drop no grant is made until the flush, so the dropped
  // entries are always the queue's youngest.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    stage_d = stage_q;
    if (grant_i && !pop_i) begin
      stage_d = stage_q + 1'b1;
    end else if (pop_i && !grant_i) begin
      stage_d = stage_q - 1'b1;
    end
  end

  always_comb begin
    cnt_d = cnt_q;
    if ((grant_i && !aborting_q) && !pop_counted_i) begin
      cnt_d = cnt_q + 1'b1;
    end else if (pop_counted_i && !(grant_i && !aborting_q)) begin
      cnt_d = cnt_q - 1'b1;
    end
  end

  assign conv_pop = pop_conv_i ? conv_q - 1'b1 : conv_q;
  assign drop_pop = pop_drop_i ? drop_q - 1'b1 : drop_q;
  assign keep = cnt_d - conv_pop - drop_pop - stage_t'(lock_plain_i);

  assign abort_start = abort_i && en_q;
  assign halt_err    = (cw_err_i && qcfg_i.halt_policy) || cw_halt_i ||
                       (desc_err_i && qcfg_i.halt_policy);
  // Clearing the enable drops like a halt: the grant of the cycle in which the register falls
  // (en_q is still high) is in cnt_d, so it is dropped too, and no grant follows (req_o needs
  // en_q, then the ring reset). Only an offer already waiting for ready leaves.
  assign disable_start = en_q && !qcfg_i.enable;
  // An abort in progress completes everything ABORTED, so a halt then drops nothing.
  assign drop_start = (halt_err || disable_start) && !aborting_q && !abort_start && (keep != '0);

  always_comb begin
    conv_d = conv_pop;
    drop_d = drop_pop;
    if (abort_start) begin
      conv_d = conv_pop + keep;
    end else if (drop_start) begin
      drop_d = drop_pop + keep;
    end
  end

  assign flush_now = flush_q && (stage_q == '0) && !fetch_busy_i;

  always_comb begin
    flush_d = flush_q;
    if (queue_reset || flush_now) begin
      flush_d = 1'b0;
    end else if (drop_start) begin
      flush_d = 1'b1;
    end
  end

  // Set wins: a disable in the cycle a pending reset completes needs a reset of its own (the
  // register fell again, so en_q is low from the next cycle and the reset follows at once).
  always_comb begin
    reset_pend_d = reset_pend_q;
    if (disable_start) begin
      reset_pend_d = 1'b1;
    end else if (queue_reset) begin
      reset_pend_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q      <= '0;
      cnt_q        <= '0;
      conv_q       <= '0;
      drop_q       <= '0;
      flush_q      <= 1'b0;
      reset_pend_q <= 1'b0;
    end else begin
      stage_q      <= stage_d;
      cnt_q        <= cnt_d;
      conv_q       <= conv_d;
      drop_q       <= drop_d;
      flush_q      <= flush_d;
      reset_pend_q <= reset_pend_d;
    end
  end

  assign mark_conv_o = (conv_q != '0);
  assign mark_drop_o = (conv_q == '0) && (drop_q != '0);

  // ---------------------------------------------------------------------------------------------
  // SQ head, grant pointer, abort and HALT
  // ---------------------------------------------------------------------------------------------
  // An abort written while a disable's reset is pending runs once the reset is done, from SQ
  // index 0 up to the tail seen at the abort.
  assign abort_done  = aborting_q && !flush_q && !reset_pend_q && (grant_ptr_q == abort_tail_q);

  always_comb begin
    sq_head_d = sq_head_q;
    if (queue_reset) begin
      sq_head_d = '0;
    end else if (pop_i && !pop_drop_i) begin
      sq_head_d = (sq_head_q + 1'b1) & sq_mask;
    end
  end

  // A flush starts only when the launch stage holds nothing of the queue, so the SQ head is
  // then the first dropped descriptor (or the next one to grant).
  always_comb begin
    grant_ptr_d = grant_ptr_q;
    if (queue_reset) begin
      grant_ptr_d = '0;
    end else if (flush_now) begin
      grant_ptr_d = sq_head_q;
    end else if (grant_i) begin
      grant_ptr_d = (grant_ptr_q + 1'b1) & sq_mask;
    end
  end

  // A disable ends an abort at once (its marked entries still leave ABORTED): the abort flag
  // seen after the ring reset is then only that of an abort written after the queue was
  // enabled again.
  always_comb begin
    aborting_d = aborting_q;
    if (disable_start) begin
      aborting_d = 1'b0;
    end else if (abort_start) begin
      aborting_d = 1'b1;
    end else if (abort_done) begin
      aborting_d = 1'b0;
    end
  end

  // Set wins over restart; a restart during an abort is ignored (the abort ends halted).
  assign halt_set = halt_err || (abort_done && !abort_start);

  always_comb begin
    halted_d = halted_q;
    if (queue_reset) begin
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
      grant_ptr_q  <= '0;
      aborting_q   <= 1'b0;
      abort_tail_q <= '0;
      halted_q     <= 1'b0;
    end else begin
      sq_head_q   <= sq_head_d;
      grant_ptr_q <= grant_ptr_d;
      aborting_q  <= aborting_d;
      halted_q    <= halted_d;
      if (abort_start) begin
        abort_tail_q <= tail;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // CQ reservation and completions outstanding
  // ---------------------------------------------------------------------------------------------
  // A grant takes one reservation; a written record (cw_cpl_done) or a dropped entry returns one.
  always_comb begin
    resv_d = resv_q;
    unique case ({
      grant_i, cw_cpl_done_i, pop_drop_i
    })
      3'b100: resv_d = resv_q + 1'b1;
      3'b010, 3'b001, 3'b111: resv_d = resv_q - 1'b1;
      3'b011: resv_d = resv_q - RESV_W'(2);
      default: resv_d = resv_q;
    endcase
  end

  // Completions outstanding: a descriptor that left on job_o or dcpl_o counts until its record's
  // BRESP (cw_cpl_done, one per record, written or failed), so a direct completion waiting in
  // the completion writer keeps the queue from reading as idle.
  assign left_out = pop_i && !pop_drop_i;

  always_comb begin
    inflight_d = inflight_q;
    if (left_out && !cw_cpl_done_i) begin
      inflight_d = inflight_q + 1'b1;
    end else if (cw_cpl_done_i && !left_out) begin
      inflight_d = inflight_q - 1'b1;
    end
  end

  // Room = CQ entries - 1 - (records in the CQ + records pending). Software may take a record
  // as soon as it is in memory, before its BRESP moves cq_tail, so CQ_HEAD can be ahead of the
  // tail by the records being written; those are still pending (in resv_q), so the occupancy
  // cq_tail - cq_head + resv_q is exact modulo the ring size and below it: it is taken modulo
  // the ring, and a head ahead of the tail does not read as a full CQ. The completion writer
  // moves its tail in the cycle of the matching cw_cpl_done pulse, one cycle before resv_q
  // drops; the pulse is subtracted here, so the sum neither over- nor undercounts.
  assign cq_sum  = cq_tail_i - cq_head_q + resv_q[RING_IDX_W-1:0] - RING_IDX_W'(cw_cpl_done_i);
  assign cq_occ  = cq_sum & cq_mask;
  assign cq_free = cq_mask - cq_occ;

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
      room1_q      <= (cq_free != '0);
      room2_q      <= (cq_free > RING_IDX_W'(1));
      grant_prev_q <= grant_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Arbitration request and fetch control
  // ---------------------------------------------------------------------------------------------
  assign room_ok = grant_prev_q ? room2_q : room1_q;
  assign fence_ok = !head_fence_i || (resv_q == '0);
  assign req_o = en_q && !reset_pend_q && head_valid_i && room_ok && !flush_q &&
                 (aborting_q || (eng_enable_i && !halted_q && fence_ok));

  assign fetch_en_o = en_q && !reset_pend_q && (eng_enable_i || aborting_q) && !flush_q;
  assign fetch_limit_o = aborting_q ? abort_tail_q : tail;
  assign fetch_reset_o = queue_reset || flush_now;
  assign fetch_reset_ptr_o = queue_reset ? '0 : sq_head_q;

  assign grant_ptr_o = grant_ptr_q;
  assign aborting_o = aborting_q;
  assign sq_head_o = sq_head_q;
  assign halted_o = halted_q;
  assign inflight_o = inflight_q;
  assign idle_o = (resv_q == '0) && (inflight_q == '0) && !fetch_busy_i;

endmodule
