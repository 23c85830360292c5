// hce_cplw_bind: binds hce_cplw_chk into the completion writer: in-order CQ tail properties,
// proved by dv/formal/hce_cplw_tail_formal.
// Latency  : none (assertions only).
// Handshake: none. Compile with the design and hce_cplw_chk.sv.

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
