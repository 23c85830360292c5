// hce_order_bind: binds the checkers of the formally proved ordering logic: the asynchronous
// FIFO's pointers and flags (every instance), the dispatcher window's ordering matrices and the
// completion writer's in-order CQ tail. The same properties are proved by dv/formal.
// Latency  : none (assertions only).
// Handshake: none. Compile with the design and the checkers; the bind statements apply to every
//            instance of the modules.

bind hce_async_fifo hce_async_fifo_chk #(
    .DEPTH(DEPTH)
) u_async_fifo_chk (
    .wr_clk_i  (wr_clk_i),
    .wr_rst_ni (wr_rst_ni),
    .rd_clk_i  (rd_clk_i),
    .rd_rst_ni (rd_rst_ni),
    .wr_bin_i  (wr_bin_q),
    .wr_gray_i (wr_gray_q),
    .rd_bin_i  (rd_bin_q),
    .rd_gray_i (rd_gray_q),
    .wr_ready_i(wr_ready_o),
    .rd_valid_i(rd_valid_o)
);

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

bind hce_cplw hce_cplw_chk #(
    .NUM_QUEUES   (NUM_QUEUES),
    .CPL_PER_QUEUE(hce_dma_pkg::CPL_PER_QUEUE)
) u_cplw_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .take_i      (take),
    .take_queue_i(sel_queue),
    .b_fire_i    (b_fire),
    .b_queue_i   (b_queue),
    .b_err_i     (b_i.resp[1]),
    .iss_i       (iss_q),
    .tail_i      (tail_q),
    .closed_i    (closed_q),
    .reinit_i    (reinit),
    .qcfg_i      (qcfg_i)
);
