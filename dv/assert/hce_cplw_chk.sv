// hce_cplw_chk: in-order CQ tail checker of the completion writer (concurrent SVA, bound into
// hce_cplw), the properties proved by dv/formal/hce_cplw_tail_formal.
// Function : per queue, the CQ tail moves only on an OKAY BRESP of the open queue, by one entry
//            in ring order, or to 0 at the ring restart; on an open queue the entries from the
//            tail to the issue pointer are the records in flight (AW handshakes less BRESP
//            handshakes, modulo the ring size); each OKAY BRESP of an open queue releases the
//            oldest record of the queue, whose ring entry is the tail (a model FIFO of the entries each AW
//            wrote); at most CPL_PER_QUEUE records of a queue in flight.
// Latency  : properties sampled at the rising edge of clk_i; disabled in reset.
// Handshake: observes only.
module hce_cplw_chk
  import hce_pkg::*;
#(
    parameter  int unsigned NUM_QUEUES    = 8,
    parameter  int unsigned CPL_PER_QUEUE = 4,
    localparam int unsigned QIDX_W        = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1,
    localparam int unsigned CNT_W         = $clog2(CPL_PER_QUEUE + 1),
    localparam int unsigned SLOT_W        = $clog2(CPL_PER_QUEUE)
) (
    input logic                       clk_i,                     // aclk
    input logic                       rst_ni,                    // reset, active low
    input logic                       take_i,                    // record AW handshake
    input logic      [    QIDX_W-1:0] take_queue_i,              // its queue
    input logic                       b_fire_i,                  // BRESP handshake
    input logic      [    QIDX_W-1:0] b_queue_i,                 // its queue
    input logic                       b_err_i,                   // SLVERR or DECERR
    input logic      [RING_IDX_W-1:0] iss_i       [NUM_QUEUES],  // issue pointers
    input logic      [RING_IDX_W-1:0] tail_i      [NUM_QUEUES],  // CQ tails
    input logic      [NUM_QUEUES-1:0] closed_i,                  // record write failed: closed
    input logic      [NUM_QUEUES-1:0] reinit_i,                  // ring restart in this cycle
    input hce_qcfg_t                  qcfg_i      [NUM_QUEUES]   // ring sizes (cq_log2)
);

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : gen_queue
    logic                  q_take;
    logic                  q_bresp;
    logic                  q_adv;
    logic [RING_IDX_W-1:0] last_idx;
    logic [RING_IDX_W-1:0] tail_next;
    logic [     CNT_W-1:0] infl_q;
    logic [    SLOT_W-1:0] wr_slot_q;
    logic [    SLOT_W-1:0] rd_slot_q;
    logic [RING_IDX_W-1:0] entry_q   [CPL_PER_QUEUE];

    assign q_take = take_i && (take_queue_i == QIDX_W'(q));
    assign q_bresp = b_fire_i && (b_queue_i == QIDX_W'(q));
    assign q_adv = q_bresp && !b_err_i && !closed_i[q];
    assign last_idx = RING_IDX_W'((RING_IDX_W'(1) << qcfg_i[q].cq_log2) - RING_IDX_W'(1));
    assign tail_next = reinit_i[q] ? '0 : !q_adv ? tail_i[q] :
        (tail_i[q] == last_idx) ? '0 : tail_i[q] + 1'b1;

    // Model FIFO of the ring entries of the queue's records in flight, in AW order.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        infl_q    <= '0;
        wr_slot_q <= '0;
        rd_slot_q <= '0;
      end else begin
        infl_q <= infl_q + CNT_W'(q_take) - CNT_W'(q_bresp);
        if (q_take) begin
          wr_slot_q <= wr_slot_q + 1'b1;
        end
        if (q_bresp) begin
          rd_slot_q <= rd_slot_q + 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (q_take) begin
        entry_q[wr_slot_q] <= iss_i[q];
      end
    end

    // The expected tail is registered here rather than taken with $past, which Verilator
    // resolves to the first generate instance's signal in every instance.
    logic [RING_IDX_W-1:0] tail_next_q;
    logic                  past_ok_q;
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tail_next_q <= '0;
        past_ok_q   <= 1'b0;
      end else begin
        tail_next_q <= tail_next;
        past_ok_q   <= 1'b1;
      end
    end

    a_tail_step :
    assert property (@(posedge clk_i) disable iff (!rst_ni) past_ok_q |-> tail_i[q] == tail_next_q)
    else $error("hce_cplw_chk: CQ tail of queue %0d moved without an OKAY BRESP", q);

    a_records_in_flight :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(infl_q) <= CPL_PER_QUEUE)
    else $error("hce_cplw_chk: queue %0d has more than CPL_PER_QUEUE records in flight", q);

    a_bresp_has_record :
    assert property (@(posedge clk_i) disable iff (!rst_ni) q_bresp |-> infl_q != '0)
    else $error("hce_cplw_chk: BRESP of queue %0d without a record in flight", q);

    a_open_span :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !closed_i[q] |->
                     ((iss_i[q] - tail_i[q]) & last_idx) == (RING_IDX_W'(infl_q) & last_idx))
    else $error("hce_cplw_chk: queue %0d: tail to issue pointer is not the records in flight", q);

    a_inorder_tail :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     q_adv |-> tail_i[q] == entry_q[rd_slot_q])
    else $error("hce_cplw_chk: queue %0d: OKAY BRESP of a record not at the CQ tail", q);
  end

endmodule
