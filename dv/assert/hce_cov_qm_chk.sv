// hce_cov_qm_chk: test-plan cover point of one queue of the queue manager (cover property,
// bound into hce_qm_queue; make coverage reads its count, --coverage-user).
// Function : Q_REENABLE: the queue's enable is set again while the ring reset of its disable is
//            still pending (a descriptor read or a launch-stage entry of the queue outstanding).
// Latency  : sampled at the rising edge of the queue manager's clock.
// Handshake: observes only.
module hce_cov_qm_chk (
    input logic clk_i,        // aclk
    input logic rst_ni,       // aclk reset, active low
    input logic enable_i,     // QREG_CTRL.enable as written
    input logic en_i,         // the enable as the queue saw it in the last cycle
    input logic reset_pend_i  // a disable's ring reset not yet done
);

  Q_REENABLE :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (enable_i && !en_i && reset_pend_i));

endmodule
