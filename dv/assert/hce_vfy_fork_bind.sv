// hce_vfy_fork_bind: binds hce_vfy_fork_chk into the one-read-stream pairing of verified jobs.
// Latency  : none (assertions only).
// Handshake: none. Compile with the design, hce_hs_chk.sv and hce_vfy_fork_chk.sv.

bind hce_vfy_fork hce_vfy_fork_chk #(
    .NUM_CORES (NUM_CORES),
    .AXI_DATA_W(AXI_DATA_W)
) u_vfy_fork_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .take_i      (take),
    .job_i       (job_i),
    .live_i      (live),
    .peer_i      (peer_q),
    .fol_i       (fol_q),
    .busy_i      (busy),
    .x_valid_i   (x_rd_valid_i),
    .x_ready_i   (x_rd_ready_o),
    .cl_valid_i  (cl_rd_valid_o),
    .cl_ready_i  (cl_rd_ready_i),
    .cl_meta_i   (cl_rd_meta_o),
    .cl_data_i   (cl_rd_data_o),
    .buf_push_i  (buf_push),
    .buf_pop_i   (buf_pop),
    .buf_cnt_i   (buf_cnt),
    .stub_offer_i(stub_offer),
    .pdone_i     (pdone),
    .fcmd_i      (fcmd_q),
    .arb_valid_i (arb_cmd_valid_o),
    .cmd_i       (cl_cmd_i)
);
