// hce_cts_tree_dual_bind: binds hce_cts_tree_dual_chk into every hce_cts_tree_dual.
// Function : the checker on lane 1's sharing, the output port, the spill sequence and the
//            injection gate of the two tree contexts (gen_ctx[j].u_tree).
// Latency  : none (assertions only).
// Handshake: none. Compile with the design and hce_cts_tree_dual_chk.sv.

bind hce_cts_tree_dual hce_cts_tree_dual_chk u_cts_tree_dual_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .pass_valid(x_pass_valid),
    .pad_valid(x_pad_valid),
    .fb_expect({gen_ctx[1].u_tree.fb_expect_q[0], gen_ctx[0].u_tree.fb_expect_q[1]}),
    .start(x_start),
    .pair(ctrl_cts_pair_i),
    .job_open({gen_ctx[1].u_tree.job_q, gen_ctx[0].u_tree.job_q}),
    .pair_open (gen_ctx[0].u_tree.job_q && gen_ctx[0].u_tree.u_ctl.pair_q &&
        !gen_ctx[0].u_tree.u_ctl.end_o),
    .out_valid(x_out_valid),
    .out_start({gen_ctx[1].out_start_ctx, gen_ctx[0].out_start_ctx}),
    .spill_cnt({gen_ctx[1].u_tree.u_ctl.spill_cnt_q, gen_ctx[0].u_tree.u_ctl.spill_cnt_q}),
    .inj_fired({inj_fired1, inj_fired0}),
    .evt_any(evt_any),
    .evq_push(evq_in_valid),
    .evq_ready(evq_in_ready),
    .evq_busy(evq_out_valid),
    .scq_push(scq_in_valid),
    .scq_ready(scq_in_ready)
);
