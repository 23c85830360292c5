// hce_cov_bind: binds the cover-point checkers of the test plan (doc/testplan.rst): the
// dispatcher window, the completion writer, the RAS unit, the engine's core-job channel, the
// ports of hce_top, the read DMA's spill reads, the SAMPLE jobs' completions and each queue's
// re-enable. make coverage counts their cover properties (--coverage-user).
// Latency  : none (cover properties only).
// Handshake: none.

bind hce_disp_win hce_cov_job_chk #(
    .DISPATCH_WINDOW(DISPATCH_WINDOW),
    .NUM_CORES      (NUM_CORES)
) u_cov_job_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .alloc_i      (alloc),
    .cmd_i        (cmd_i),
    .done_valid_i (done_valid_i),
    .done_i       (done_i),
    .job_i        (ent_job_q),
    .running_i    (ent_running),
    .pairs_i      (ent_pairs_q),
    .core_i       (ent_core_q),
    .lane_i       (ent_lane_q),
    .fill_i       (fill_ent_i),
    .fill_bypass_i(fill_bypass_i),
    .fill_core_i  (fill_core_i),
    .fill_lane_i  (fill_lane_i)
);

bind hce_cplw hce_cov_cpl_chk #(
    .NUM_QUEUES(NUM_QUEUES)
) u_cov_cpl_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .ev_fire_i    (ev_fire),
    .ev_queue_i   (ev_queue),
    .ev_status_i  (ev_info.status),
    .ev_is_job_i  (ev_info.is_job),
    .ev_written_i (ev_written),
    .take_i       (take),
    .take_queue_i (sel_queue),
    .take_phase_i (sel_rec.phase),
    .take_sq_idx_i(sel_info.sq_idx),
    .b_fire_i     (b_fire),
    .b_queue_i    (b_queue),
    .b_err_i      (b_i.resp[1]),
    .err_rec_i    (err_rec_valid_o && err_rec_ready_i)
);

bind hce_ras hce_cov_ras_chk u_cov_ras_chk (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .rdbuf_evt_i          (rdbuf_evt_i),
    .descbuf_evt_i        (descbuf_evt_i),
    .rdbuf_scrub_valid_i  (rdbuf_scrub_valid_i),
    .descbuf_scrub_valid_i(descbuf_scrub_valid_i),
    .ras_evt_valid_i      (ras_evt_valid_i),
    .ras_evt_i            (ras_evt_i)
);

bind hce_eng_top hce_cov_eng_chk #(
    .NUM_CORES(NUM_CORES)
) u_cov_eng_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .job_valid_i(disp_cl_job_valid),
    .job_ready_i(cl_disp_job_ready),
    .job_i      (disp_cl_job)
);

bind hce_top hce_cov_port_chk #(
    .NUM_QUEUES(NUM_QUEUES),
    .AXI_DATA_W(AXI_DATA_W)
) u_cov_port_chk (
    .aclk       (aclk),
    .aresetn    (aresetn),
    .eresetn    (eresetn),
    .awvalid    (m_axi_awvalid),
    .awready    (m_axi_awready),
    .awid       (m_axi_awid),
    .awaddr     (m_axi_awaddr),
    .wvalid     (m_axi_wvalid),
    .wready     (m_axi_wready),
    .wlast      (m_axi_wlast),
    .bvalid     (m_axi_bvalid),
    .bready     (m_axi_bready),
    .bid        (m_axi_bid),
    .bresp      (m_axi_bresp),
    .arvalid    (m_axi_arvalid),
    .arready    (m_axi_arready),
    .arid       (m_axi_arid),
    .araddr     (m_axi_araddr),
    .arlen      (m_axi_arlen),
    .rvalid     (m_axi_rvalid),
    .rready     (m_axi_rready),
    .rid        (m_axi_rid),
    .rresp      (m_axi_rresp),
    .rlast      (m_axi_rlast),
    .s_awaddr   (s_axil_awaddr),
    .s_awvalid  (s_axil_awvalid),
    .s_awready  (s_axil_awready),
    .s_wdata    (s_axil_wdata),
    .s_wvalid   (s_axil_wvalid),
    .s_wready   (s_axil_wready),
    .s_bresp    (s_axil_bresp),
    .s_bvalid   (s_axil_bvalid),
    .s_bready   (s_axil_bready),
    .s_araddr   (s_axil_araddr),
    .s_arvalid  (s_axil_arvalid),
    .s_arready  (s_axil_arready),
    .s_rdata    (s_axil_rdata),
    .s_rvalid   (s_axil_rvalid),
    .s_rready   (s_axil_rready),
    .key_valid  (key_valid_i),
    .key_ready  (key_ready_o),
    .key_zeroize(key_zeroize_i),
    .irq_cq     (irq_cq_o),
    .irq_err    (irq_err_o)
);

bind hce_qm_arb hce_cov_wrr_chk #(
    .N       (N),
    .WEIGHT_W(WEIGHT_W)
) u_cov_wrr_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .req_i        (req_i),
    .weight_eff_i (weight_eff),
    .round_start_i(round_start),
    .gnt_fire_i   (gnt_fire),
    .gnt_idx_i    (gnt_idx_o)
);

bind hce_qm_queue hce_cov_cq_chk u_cov_cq_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .en_i        (en_q),
    .head_valid_i(head_valid_i),
    .room_ok_i   (room_ok),
    .flush_i     (flush_q),
    .cq_head_wr_i(cq_head_wr_i)
);

bind hce_qm_launch hce_cov_dec_chk u_cov_dec_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (fifo_push),
    .entry_i(dec_entry)
);

// Spill reads: issued through the read DMA as commands with the spill flag (data ID class).
bind hce_rdma_split hce_cov_spill_chk u_cov_spill_chk (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .load_i    (load),
    .head_vld_i(head_valid),
    .head_spl_i(head.spill),
    .head_ok_i (head_ok)
);

bind hce_rdma hce_cov_rdma_chk #(
    .NUM_STREAMS(NUM_STREAMS)
) u_cov_rdma_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .cmd_take_i (split_cmd_valid & split_cmd_ready),
    .cmd_spill_i(cmd_q.spill),
    .out_take_i (out_valid_o & out_ready_i),
    .out_meta_i (out_meta_o)
);

// SAMPLE jobs' failed coefficient writes: launches at the queue manager, WRITE_BUS at the
// completion writer (both in the bus domain).
bind hce_bus_top hce_cov_smp_chk #(
    .WINDOW    (DISPATCH_WINDOW),
    .NUM_QUEUES(NUM_QUEUES)
) u_cov_smp_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .launch_i   (qm_cmd_job_valid && cmd_qm_job_ready),
    .job_i      (qm_cmd_job),
    .ev_fire_i  (u_dma.u_cplw.ev_fire),
    .ev_queue_i (u_dma.u_cplw.ev_queue),
    .ev_status_i(u_dma.u_cplw.ev_info.status),
    .ev_sq_idx_i(u_dma.u_cplw.ev_info.sq_idx)
);

bind hce_qm_queue hce_cov_qm_chk u_cov_qm_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .enable_i    (qcfg_i.enable),
    .en_i        (en_q),
    .reset_pend_i(reset_pend_q)
);
