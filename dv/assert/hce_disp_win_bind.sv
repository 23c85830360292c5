// hce_disp_win_bind: binds hce_disp_win_chk into the dispatcher's job window: ordering-matrix
// properties, proved by dv/formal/hce_disp_order_formal.
// Latency  : none (assertions only).
// Handshake: none. Compile with the design and hce_disp_win_chk.sv.

bind hce_disp_win hce_disp_win_chk #(
    .DISPATCH_WINDOW(DISPATCH_WINDOW)
) u_disp_win_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .valid_i     (ent_valid),
    .waiting_i   (ent_waiting),
    .older_i     (older_q),
    .blk_queue_i (blk_queue_q),
    .blk_ctx_i   (blk_ctx_q),
    .queue_i     (ent_queue_q),
    .ctx_user_i  (ent_ctx_user_q),
    .ctx_rdonly_i(ent_ctx_rdonly_q),
    .job_i       (ent_job_q),
    .ord_ok_i    (ent_ord_ok_o),
    .alloc_i     (alloc),
    .alloc_idx_i (alloc_idx)
);
