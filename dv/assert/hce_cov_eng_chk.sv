// hce_cov_eng_chk: test-plan cover points seen at the engine's core-job channel (cover
// properties, bound into hce_eng_top; make coverage reads their counts, --coverage-user).
// Function : a core job taken by its cluster with the context resident on its core-lane (no
//            restore), and a job taken by the last core.
// Latency  : sampled at the rising edge of clk_i (eclk); disabled in reset.
// Handshake: observes only.
// The checker reads only the fields its points need.
/* verilator lint_off UNUSEDSIGNAL */
module hce_cov_eng_chk
  import hce_pkg::*;
#(
    parameter int unsigned NUM_CORES = 4
) (
    input logic                          clk_i,        // eclk
    input logic                          rst_ni,       // reset, active low
    input logic          [NUM_CORES-1:0] job_valid_i,  // core-job offer per core
    input logic          [NUM_CORES-1:0] job_ready_i,  // taken per core
    input hce_core_job_t                 job_i         // shared payload
);

  logic taken;
  assign taken = (job_valid_i & job_ready_i) != '0;

  UC4_RESIDENCY_PERF :
  cover property (@(posedge clk_i) disable iff (!rst_ni) taken && job_i.ctx_resident);

  DISP_PLACEMENT_RULE__LAST_CORE_TAKEN :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  job_valid_i[NUM_CORES-1] && job_ready_i[NUM_CORES-1]);

endmodule
/* verilator lint_on UNUSEDSIGNAL */
