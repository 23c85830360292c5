// hce_cov_dec_chk: test-plan cover point SAMPLE_DESC_INVALID at the queue manager's descriptor
// decode (cover property, bound into hce_qm_launch; make coverage reads its count,
// --coverage-user).
// Function : a decoded SAMPLE descriptor entering the launch FIFO with DESC_INVALID, and a valid
//            one.
// Latency  : sampled at the rising edge of clk_i (aclk); disabled in reset.
// Handshake: observes only.
/* verilator lint_off UNUSEDSIGNAL */
module hce_cov_dec_chk
  import hce_pkg::*;
  import hce_qm_pkg::*;
(
    input logic          clk_i,   // clock
    input logic          rst_ni,  // reset, active low
    input logic          push_i,  // decoded entry enters the launch FIFO
    input hce_qm_entry_t entry_i  // the entry
);

  logic smp;
  assign smp = push_i && entry_i.desc.op == OP_SAMPLE;

  SAMPLE_DESC_INVALID__INVALID :
  cover property (@(posedge clk_i) disable iff (!rst_ni) smp && entry_i.status == ST_DESC_INVALID);

  SAMPLE_DESC_INVALID__VALID :
  cover property (@(posedge clk_i) disable iff (!rst_ni) smp && entry_i.is_job);

endmodule
/* verilator lint_on UNUSEDSIGNAL */
