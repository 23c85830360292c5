// hce_cov_cq_chk: test-plan cover point Q_CQ_FULL_STALL at one queue of the queue manager (cover
// properties, bound into hce_qm_queue; make coverage reads their counts, --coverage-user).
// Function : the queue is enabled and has its head descriptor buffered but no CQ room, so it
//            does not request the launch (the stall); a CQ_HEAD write while it stalls (the
//            release by software).
// Latency  : sampled at the rising edge of clk_i (aclk); disabled in reset.
// Handshake: observes only.
module hce_cov_cq_chk (
    input logic clk_i,         // clock
    input logic rst_ni,        // reset, active low
    input logic en_i,          // queue enabled
    input logic head_valid_i,  // head descriptor buffered
    input logic room_ok_i,     // CQ room for a grant
    input logic flush_i,       // prefetch being discarded
    input logic cq_head_wr_i   // software wrote CQ_HEAD
);

  logic stall;
  assign stall = en_i && head_valid_i && !room_ok_i && !flush_i;

  Q_CQ_FULL_STALL__STALL :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stall);

  Q_CQ_FULL_STALL__RELEASE :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stall && cq_head_wr_i);

endmodule
