// hce_core_bind: binds the unified-core and squeeze checkers.
// Function : hce_core_chk into every hce_core (ports plus the controller's bank-source
//            selects); handshake checkers on the squeeze unit's command, digest and output
//            channels, a one-hot check that the squeeze never takes a command while emitting.
// Latency  : none.
// Handshake: observes only.
bind hce_core hce_core_chk u_core_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .cmd_valid_i  (cmd_valid_i),
    .cmd_ready_i  (cmd_ready_o),
    .cmd_i        (cmd_i),
    .busy_i       (busy_o),
    .bb_wr_valid_i(bb_wr_valid_i),
    .bb_wr_idx_i  (bb_wr_i.idx),
    .bb_wr_mask_i (bb_wr_i.half_mask),
    .dig_valid_i  (dig_valid_o),
    .dig_ready_i  (dig_ready_i),
    .dig_words_i  (dig_words_o),
    .st_rd_en_i   (st_rd_en_i),
    .st_wr_en_i   (st_wr_en_i),
    .par_err_i    (par_err_o),
    .par_grp_i    (par_grp_o),
    .par_lane_i   (par_lane_o),
    .par_multi_i  (par_multi_o),
    .mid_bad_i    (mid_bad_o),
    .mid_grp_i    (mid_grp_o),
    .mid_word_i   (mid_word_o),
    .mid_multi_i  (mid_multi_o),
    .init_mid_i   (ctrl_init_mid),
    .bank_inj_i   (par_inj_fired_o),
    .bank_lane_i  (bank_lane),
    .mid_words_i  (mid_words),
    .clear_i      (|ctrl_clear),
    .init_sha_i   (ctrl_init_sha),
    .init_kec_i   (ctrl_init_kec),
    .st_wr_sha_i  (ctrl_st_wr_sha),
    .st_wr_kec_i  (ctrl_st_wr_kec),
    .sha_load_i   (ctrl_sha_load),
    .sha_step_i   (ctrl_sha_step),
    .sha_round_i  (ctrl_sha_round),
    .chain_step_i (ctrl_chain_step),
    .kec_round_i  (ctrl_kec_round),
    .patch_we_i   (bbuf_patch_we),
    .patch_i      (bb_patch_i)
);

bind hce_squeeze hce_hs_chk #(
    .WIDTH($bits(hce_pkg::hce_sqz_cmd_t))
) u_sqz_cmd_hs_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(cmd_valid_i),
    .ready_i(cmd_ready_o),
    .data_i (cmd_i)
);

bind hce_squeeze hce_hs_chk #(
    .WIDTH(hce_pkg::BLK_WORDS * hce_pkg::WORD_W)
) u_sqz_dig_hs_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(dig_valid_i),
    .ready_i(dig_ready_o),
    .data_i (dig_words_i)
);

bind hce_squeeze hce_hs_chk #(
    .WIDTH($bits(hce_pkg::hce_out_word_t))
) u_sqz_out_hs_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(out_valid_o),
    .ready_i(out_ready_i),
    .data_i (out_o)
);

bind hce_squeeze hce_onehot_chk #(
    .N(2)
) u_sqz_phase_chk (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (1'b0),
    .vec_i ({cmd_take, out_load})
);
