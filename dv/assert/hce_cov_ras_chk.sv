// hce_cov_ras_chk: test-plan cover points seen at the RAS unit (cover properties, bound into
// hce_ras; make coverage reads their counts, --coverage-user).
// Function : each cover property is named after its point of doc/testplan.rst (NAME__part).
//            Events: a corrected event of each protected RAM (bus-domain buffers and the
//            engine-domain events), a scrub report of an uncorrectable word no job read, the
//            midstate parity events.
// Latency  : sampled at the rising edge of clk_i (aclk); disabled in reset.
// Handshake: observes only.
// The checker reads only the fields its points need.
/* verilator lint_off UNUSEDSIGNAL */
module hce_cov_ras_chk
  import hce_pkg::*;
(
    input logic         clk_i,                  // aclk
    input logic         rst_ni,                 // reset, active low
    input hce_ecc_evt_t rdbuf_evt_i,            // read reorder buffer
    input hce_ecc_evt_t descbuf_evt_i,          // descriptor buffer
    input logic         rdbuf_scrub_valid_i,    // uncorrectable, no job
    input logic         descbuf_scrub_valid_i,  // uncorrectable, no job
    input logic         ras_evt_valid_i,        // engine-domain event
    input hce_ras_evt_t ras_evt_i               // event
);

  logic eng_corr;
  assign eng_corr = ras_evt_valid_i && ras_evt_i.evt.corr;

  logic no_job_rpt;  // a scrub report: uncorrectable word that no job read
  assign no_job_rpt = rdbuf_scrub_valid_i || descbuf_scrub_valid_i ||
      (ras_evt_valid_i && !ras_evt_i.evt.corr && !ras_evt_i.evt.uncorr);

  `define HCE_COV(name, expr) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (expr));

  `HCE_COV(UC5_SINGLE_BIT_PER_RAM__RD_BUF, rdbuf_evt_i.corr)
  `HCE_COV(UC5_SINGLE_BIT_PER_RAM__DESC_BUF, descbuf_evt_i.corr)
  `HCE_COV(UC5_SINGLE_BIT_PER_RAM__CTX, eng_corr && ras_evt_i.ram == RAM_CTX)
  `HCE_COV(UC5_SINGLE_BIT_PER_RAM__KEY, eng_corr && ras_evt_i.ram == RAM_KEY)
  `HCE_COV(UC5_SINGLE_BIT_PER_RAM__NODE_STACK, eng_corr && ras_evt_i.ram == RAM_NODE_STACK)
  `HCE_COV(UC5_SINGLE_BIT_PER_RAM__STATE_BANK, eng_corr && ras_evt_i.ram == RAM_STATE_BANK)
  `HCE_COV(RAS_NO_JOB_RECORD, no_job_rpt)
  `HCE_COV(RAS_MIDSTATE_PARITY__CORR, eng_corr && ras_evt_i.ram == RAM_MIDSTATE)
  `HCE_COV(RAS_MIDSTATE_PARITY__UNCORR,
           ras_evt_valid_i && ras_evt_i.evt.uncorr && ras_evt_i.ram == RAM_MIDSTATE)

  `undef HCE_COV

endmodule
/* verilator lint_on UNUSEDSIGNAL */
