// hce_cts_chain_bind: binds the chain sequencer's checker into every hce_cts_chain.
// Function : hce_cts_chain_chk on the job, pass, message and feedback channels and on the
//            block-buffer patch port.
// Latency  : none.
// Handshake: observes only.
bind hce_cts_chain hce_cts_chain_chk #(
    .TMPL_WORDS(TMPL_WORDS)
) u_cts_chain_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .start_i(ctrl_cts_start_i),
    .hmac_i(ctrl_cts_job_i.op == hce_pkg::OP_HMAC),
    .sha256_i(hce_pkg::alg_is_sha256_family(ctrl_cts_job_i.alg)),
    .chain_i(ctrl_cts_job_i.op == hce_pkg::OP_CHAIN),
    .tmpl_len_i(ctrl_cts_job_i.tmpl_len),
    .steps_i(ctrl_cts_job_i.params[7:0]),
    .digest_i(ctrl_cts_job_i.digest_bytes),
    .kill_i(ctrl_cts_kill_i),
    .pass_valid_i(cts_ctrl_pass_valid_o),
    .pass_ready_i(ctrl_cts_pass_ready_i),
    .pass_i(cts_ctrl_pass_o),
    .pad_valid_i(cts_pad_valid_o),
    .pad_ready_i(cts_pad_ready_i),
    .pad_word_i(cts_pad_word_o),
    .fb_ready_i(fb_ready_o),
    .patch_i(bb_patch_o)
);
