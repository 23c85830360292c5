// hce_common_bind: binds the generic checkers into the common cells.
// Function : FIFO overflow / underflow and exact flags (sync FIFO), handshake hold and payload
//            stability on both sides of every FIFO, skid buffer and request/acknowledge
//            crossing, credit bounds, one-hot and fair grants of both arbiters, the scrub
//            controller and its owner's slot grants.
// Latency  : none (assertions only).
// Handshake: none. Compile with the design and the checkers (assert.f); the bind statements
//            apply to every instance of the cells.

bind hce_sync_fifo hce_fifo_chk #(
    .DEPTH(DEPTH),
    .MODEL(1'b1)
) u_fifo_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (in_valid_i && in_ready_o),
    .pop_i  (out_valid_o && out_ready_i),
    .full_i (!in_ready_o),
    .empty_i(!out_valid_o)
);

bind hce_sync_fifo hce_hs_chk #(
    .WIDTH(WIDTH)
) u_in_hs_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(in_valid_i),
    .ready_i(in_ready_o),
    .data_i (in_data_i)
);

bind hce_sync_fifo hce_hs_chk #(
    .WIDTH(WIDTH)
) u_out_hs_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(out_valid_o),
    .ready_i(out_ready_i),
    .data_i (out_data_o)
);

bind hce_async_fifo hce_fifo_chk #(
    .DEPTH(DEPTH),
    .MODEL(1'b0)
) u_wr_fifo_chk (
    .clk_i  (wr_clk_i),
    .rst_ni (wr_rst_ni),
    .push_i (wr_valid_i && wr_ready_o),
    .pop_i  (1'b0),
    .full_i (!wr_ready_o),
    .empty_i(1'b0)
);

bind hce_async_fifo hce_fifo_chk #(
    .DEPTH(DEPTH),
    .MODEL(1'b0)
) u_rd_fifo_chk (
    .clk_i  (rd_clk_i),
    .rst_ni (rd_rst_ni),
    .push_i (1'b0),
    .pop_i  (rd_valid_o && rd_ready_i),
    .full_i (1'b0),
    .empty_i(!rd_valid_o)
);

bind hce_async_fifo hce_hs_chk #(
    .WIDTH(WIDTH)
) u_wr_hs_chk (
    .clk_i  (wr_clk_i),
    .rst_ni (wr_rst_ni),
    .valid_i(wr_valid_i),
    .ready_i(wr_ready_o),
    .data_i (wr_data_i)
);

bind hce_async_fifo hce_hs_chk #(
    .WIDTH(WIDTH)
) u_rd_hs_chk (
    .clk_i  (rd_clk_i),
    .rst_ni (rd_rst_ni),
    .valid_i(rd_valid_o),
    .ready_i(rd_ready_i),
    .data_i (rd_data_o)
);

bind hce_skid_buf hce_hs_chk #(
    .WIDTH(WIDTH)
) u_in_hs_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(in_valid_i),
    .ready_i(in_ready_o),
    .data_i (in_data_i)
);

bind hce_skid_buf hce_hs_chk #(
    .WIDTH(WIDTH)
) u_out_hs_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(out_valid_o),
    .ready_i(out_ready_i),
    .data_i (out_data_o)
);

bind hce_req_ack_sync hce_hs_chk #(
    .WIDTH(WIDTH)
) u_src_hs_chk (
    .clk_i  (src_clk_i),
    .rst_ni (src_rst_ni),
    .valid_i(src_valid_i),
    .ready_i(src_ready_o),
    .data_i (src_data_i)
);

bind hce_req_ack_sync hce_hs_chk #(
    .WIDTH(WIDTH)
) u_dst_hs_chk (
    .clk_i  (dst_clk_i),
    .rst_ni (dst_rst_ni),
    .valid_i(dst_valid_o),
    .ready_i(dst_ready_i),
    .data_i (dst_data_o)
);

bind hce_credit_cnt hce_credit_chk #(
    .MAX(MAX)
) u_credit_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .take_i (take_i),
    .give_i (give_i),
    .count_i(count_o)
);

bind hce_rr_arb hce_onehot_chk #(
    .N(N)
) u_gnt_onehot_chk (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (|req_i),
    .vec_i (gnt_o)
);

bind hce_rr_arb hce_arb_chk #(
    .N(N),
    .MAX_WAIT(N - 1)
) u_arb_chk (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .req_i   (req_i),
    .gnt_i   (gnt_o),
    .accept_i(accept_i)
);

bind hce_wrr_arb hce_onehot_chk #(
    .N(N)
) u_gnt_onehot_chk (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (|req_i),
    .vec_i (gnt_o)
);

bind hce_wrr_arb hce_arb_chk #(
    .N(N),
    .MAX_WAIT((N - 1) * ((1 << WEIGHT_W) - 1))
) u_arb_chk (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .req_i   (req_i),
    .gnt_i   (gnt_o),
    .accept_i(accept_i)
);

bind hce_scrub_ctl hce_scrub_chk #(
    .DEPTH  (DEPTH),
    .DATA_W (DATA_W),
    .RSP_LAT(RSP_LAT),
    .PARTS  (PARTS)
) u_scrub_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .enable_i     (ctrl_i.enable),
    .init_done_i  (init_done_o),
    .rd_req_i     (rd_req_o),
    .rd_addr_i    (rd_addr_o),
    .rd_gnt_i     (rd_gnt_i),
    .rsp_valid_i  (rsp_valid_i),
    .rsp_corr_i   (rsp_corr_i),
    .rsp_uncorr_i (rsp_uncorr_i),
    .rd_live_i    (rd_live_i),
    .rsp_scrub_i  (rsp_scrub_o),
    .rsp_live_i   (rsp_live_o),
    .res_fix_i    (res_fix),
    .usr_rd_en_i  (usr_rd_en_i),
    .usr_wr_en_i  (usr_wr_en_i),
    .usr_wr_addr_i(usr_wr_addr_i),
    .wb_req_i     (wb_req_o),
    .wb_addr_i    (wb_addr_o),
    .wb_data_i    (wb_data_o),
    .wb_gnt_i     (wb_gnt_i),
    .fixed_i      (fixed_o),
    .uncorr_i     (uncorr_o),
    .res_hold_i   (res_hold),
    .res_rep_i    (res_rep),
    .hf_rep_i     (hf_rep),
    .rep2_i       (rep2_q)
);
