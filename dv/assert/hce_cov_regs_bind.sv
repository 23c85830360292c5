// hce_cov_regs_bind: binds the UC4_RAS_DROPPED cover-point checker into every hce_eng_regs (the
// top level and the engine-register unit bench compile it).
// Latency  : none (cover properties only).
// Handshake: none.

bind hce_eng_regs hce_cov_regs_chk #(
    .NUM_SRC(NumRasSrc)
) u_cov_regs_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .ras_drop_i   (ras_drop_i),
    .job_aborted_i(disp_job_aborted_i)
);
