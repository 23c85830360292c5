// hce_inline_bind: binds the AXI4-Stream checker on both stream ports of the inline unit, the
//                  handshake checker on its job offer, and its invariant and cover checker.
// Function : hce_axis_chk on s_axis (the transmitter is outside: checks the environment) and on
//            m_axis (checks the unit); hce_hs_chk on job_*; hce_inline_chk inside.
// Latency  : none (assertions only).
// Handshake: none. Compile with the design, dv/assert/assert.f and this file.

bind hce_inline hce_axis_chk #(
    .DATA_W(AXI_DATA_W),
    .ID_W  (hce_inline_pkg::INL_TID_W),
    .USER_W(1)
) u_s_axis_chk (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .tvalid_i(s_axis_tvalid_i),
    .tready_i(s_axis_tready_o),
    .tdata_i (s_axis_tdata_i),
    .tkeep_i (s_axis_tkeep_i),
    .tlast_i (s_axis_tlast_i),
    .tid_i   (s_axis_tid_i),
    .tuser_i (1'b0)
);

bind hce_inline hce_axis_chk #(
    .DATA_W    (AXI_DATA_W),
    .ID_W      (hce_inline_pkg::INL_TID_W),
    .USER_W    (hce_inline_pkg::INL_TUSER_W),
    .DGST_BIT  (0),
    .STATUS_LSB(1)
) u_m_axis_chk (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .tvalid_i(m_axis_tvalid_o),
    .tready_i(m_axis_tready_i),
    .tdata_i (m_axis_tdata_o),
    .tkeep_i (m_axis_tkeep_o),
    .tlast_i (m_axis_tlast_o),
    .tid_i   (m_axis_tid_o),
    .tuser_i (m_axis_tuser_o)
);

bind hce_inline hce_hs_chk #(
    .WIDTH($bits(hce_inline_pkg::hce_inl_job_t))
) u_job_hs_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(job_valid_o),
    .ready_i(job_ready_i),
    .data_i (job_o)
);

bind hce_inline hce_inline_chk #(
    .AW   (AW),
    .DEPTH(DEPTH)
) u_inline_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .wr_ptr_i(wr_ptr),
    .free_ptr_i(free_ptr),
    .egr_push_i(u_egr.fifo_push),
    .egr_ready_i(u_egr.fifo_ready),
    .rd_push_i(|(u_rd.fifo_push & ~u_rd.fifo_ready)),
    .job_valid_i(job_valid_o),
    .job_ready_i(job_ready_i),
    .job_open_i(job_o.len_open),
    .tl_i(cnt_tl_o),
    .wait_space_i(u_ing.bt_valid && u_ing.in_pkt_q && !u_ing.space1),
    .dgst_out_i(m_axis_tvalid_o && m_axis_tready_i && m_axis_tuser_o.dgst),
    .record_out_i(u_egr.rd_valid_i && u_egr.ret_last &&
                  (u_ptab.snap_q[u_egr.tag_ret.idx].mode == hce_inline_pkg::INL_RECORD))
);

bind hce_inline_route hce_inline_route_chk #(
    .NS   (NS),
    .CNT_W(CNT_W)
) u_route_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .dcmd_valid_i(dcmd_valid_o),
    .icmd_valid_i(icmd_valid_o),
    .cnt_i       (cnt_q),
    .src_i       (src_q),
    .d_valid_i   (d_valid_i),
    .i_valid_i   (i_valid_i),
    .pop_i       (pop_vec),
    .inl_free_i  (inl_free),
    .hold_i      (hold_q)
);
