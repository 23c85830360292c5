// hce_cov_regs_chk: test-plan cover point UC4_RAS_DROPPED at the engine registers (cover
// properties, bound into hce_eng_regs by hce_cov_regs_bind; make coverage reads their counts,
// --coverage-user).
// Function : an event lost by a source of the engine RAS event collector (RAS_DROPPED), and a
//            job aborted in the dispatcher window (JOBS_ABORTED).
// Latency  : sampled at the rising edge of clk_i (eclk); disabled in reset.
// Handshake: observes only.
module hce_cov_regs_chk #(
    parameter int unsigned NUM_SRC = 21
) (
    input logic               clk_i,         // eclk
    input logic               rst_ni,        // reset, active low
    input logic [NUM_SRC-1:0] ras_drop_i,    // event lost, pulse per source
    input logic               job_aborted_i  // a window job aborted
);

  UC4_RAS_DROPPED__DROP :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ras_drop_i != '0);

  UC4_RAS_DROPPED__JOB_ABORTED :
  cover property (@(posedge clk_i) disable iff (!rst_ni) job_aborted_i);

endmodule
