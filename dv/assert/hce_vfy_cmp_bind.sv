// hce_vfy_cmp_bind: binds hce_vfy_cmp_chk into every verify compare channel.
// Latency  : none (assertions only).
// Handshake: none. Compile with the design, hce_hs_chk.sv and hce_vfy_cmp_chk.sv.

bind hce_vfy_cmp hce_vfy_cmp_chk u_vfy_cmp_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .alloc_i       (alloc_i),
    .busy_i        (busy_o),
    .run_i         (state_q == 2'd1),
    .end_i         (state_q == 2'd3),
    .prm_valid_i   (prm_valid_i),
    .prm_ready_i   (prm_ready_o),
    .prm_sts_i     (prm_word_i.kind == hce_pkg::OUT_STATUS),
    .cpy_valid_i   (cpy_valid_i),
    .cpy_ready_i   (cpy_ready_o),
    .cpy_sts_i     (cpy_word_i.kind == hce_pkg::OUT_STATUS),
    .out_valid_i   (out_valid_o),
    .out_ready_i   (out_ready_i),
    .out_i         (out_o),
    .mismatch_i    (mismatch),
    .err_end_i     (err_end),
    .p_err_i       (p_err),
    .fault_valid_i (fault_valid_o),
    .fault_detail_i(fault_detail_o)
);
