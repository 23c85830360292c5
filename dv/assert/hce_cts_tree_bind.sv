// hce_cts_tree_bind: binds hce_cts_tree_chk into every hce_cts_tree.
// Function : the checker on the tree sequencer's ports, slot pool and sub-unit handshakes,
//            on its stack controller's depth and spill counts (u_ctl) and on the node stack's
//            user ports (u_stack).
// Latency  : none (assertions only).
// Handshake: none. Compile with the design, assert.f and hce_cts_tree_chk.sv.

bind hce_cts_tree hce_cts_tree_chk #(
    .STACK_ENTRIES(STACK_ENTRIES)
) u_cts_tree_chk (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .ctrl_cts_start_i     (ctrl_cts_start_i),
    .ctrl_cts_job_i       (ctrl_cts_job_i),
    .ctrl_cts_kill_i      (ctrl_cts_kill_i),
    .cts_ctrl_pass_valid_o(cts_ctrl_pass_valid_o),
    .ctrl_cts_pass_ready_i(ctrl_cts_pass_ready_i),
    .cts_ctrl_pass_o      (cts_ctrl_pass_o),
    .cts_pad_valid_o      (cts_pad_valid_o),
    .cts_pad_ready_i      (cts_pad_ready_i),
    .cts_pad_word_o       (cts_pad_word_o),
    .cts_seq_cmd_valid_o  (cts_seq_cmd_valid_o),
    .cts_seq_cmd_ready_i  (cts_seq_cmd_ready_i),
    .cts_seq_cmd_o        (cts_seq_cmd_o),
    .cts_out_valid_o      (cts_out_valid_o),
    .cts_out_ready_i      (cts_out_ready_i),
    .cts_out_o            (cts_out_o),
    .seq_cts_ready_o      (seq_cts_ready_o),
    .cts_ctrl_err_o       (cts_ctrl_err_o),
    .cts_ctrl_idle_o      (cts_ctrl_idle_o),
    .depth_q              (u_ctl.depth_q),
    .spilled_q            (u_ctl.spilled_q),
    .limit_q              (limit_q),
    .spill_cnt_q          (u_ctl.spill_cnt_q),
    .fill_ack             (fill_ack),
    .fill_seq             (fill_seq),
    .free_q               (free_q),
    .free_first           (free_first),
    .ctl_alloc            (ctl_alloc),
    .leaf_alloc_gnt       (leaf_alloc_gnt),
    .out_start            (out_start),
    .out_busy             (out_busy),
    .do_pass              (do_pass),
    .msg_busy             (msg_busy),
    .ram_usr_rd           (u_stack.usr_rd),
    .ram_usr_rd_addr      (u_stack.usr_rd_addr),
    .ram_usr_wr           (u_stack.usr_wr),
    .ram_usr_wr_addr      (u_stack.usr_wr_addr),
    .err_sent_q           (err_sent_q)
);
