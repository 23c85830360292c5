// hce_cts_chain_bind: binds the chain sequencer's checker into every hce_cts_chain.
// Function : hce_cts_chain_chk on the pass, message and feedback channels and on the template
//            buffer's write and read selects.
// Latency  : none.
// Handshake: observes only.
bind hce_cts_chain hce_cts_chain_chk u_cts_chain_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .kill_i      (ctrl_cts_kill_i),
    .pass_valid_i(cts_ctrl_pass_valid_o),
    .pass_ready_i(ctrl_cts_pass_ready_i),
    .pass_i      (cts_ctrl_pass_o),
    .pad_valid_i (cts_pad_valid_o),
    .pad_ready_i (cts_pad_ready_i),
    .pad_word_i  (cts_pad_word_o),
    .fb_ready_i  (fb_ready_o),
    .ld_take_i   (ld_take),
    .fb_wr_i     (fb_wr),
    .out_load_i  (out_load)
);
