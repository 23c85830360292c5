// hce_dma_bind: binds the protocol checkers into the read DMA, write DMA, completion writer and
//               AXI port mux.
// Function : the AXI4 manager checker on the mux's m_axi port; handshake hold and payload
//            stability on every valid/ready port of the DMA units (commands, AR, per-stream
//            read data, output words, AW, W, job completions, direct completions, error
//            records) and on the port mux's R and B outputs to its clients (a response a client
//            does not take stays offered from the mux's hold register). FIFOs, skid buffers,
//            credit counters and arbiters inside the units are covered by the common-cell binds.
// Latency  : none (assertions only).
// Handshake: none. Compile with the design, dv/assert/assert.f and this file.

bind hce_axi_mux hce_axi4_mgr_chk #(
    .AXI_DATA_W  (AXI_DATA_W),
    .RD_DATA_MAX (RD_OUTSTANDING),
    .RD_DESC_MAX (PREFETCH_PER_QUEUE * NUM_QUEUES),
    .RD_SPILL_MAX(NUM_CORES),
    .WR_DATA_MAX (WR_OUTSTANDING),
    .WR_CPL_MAX  (CplOutMax),
    .WR_SPILL_MAX(NUM_CORES * hce_dma_pkg::SPILL_PER_CORE)
) u_axi4_mgr_chk (
    .clk_i    (clk_i),
    .rst_ni   (port_rst_ni),
    .awid_i   (m_axi_awid_o),
    .awaddr_i (m_axi_awaddr_o),
    .awlen_i  (m_axi_awlen_o),
    .awsize_i (m_axi_awsize_o),
    .awburst_i(m_axi_awburst_o),
    .awcache_i(m_axi_awcache_o),
    .awprot_i (m_axi_awprot_o),
    .awlock_i (m_axi_awlock_o),
    .awqos_i  (m_axi_awqos_o),
    .awvalid_i(m_axi_awvalid_o),
    .awready_i(m_axi_awready_i),
    .wdata_i  (m_axi_wdata_o),
    .wstrb_i  (m_axi_wstrb_o),
    .wlast_i  (m_axi_wlast_o),
    .wvalid_i (m_axi_wvalid_o),
    .wready_i (m_axi_wready_i),
    .bid_i    (m_axi_bid_i),
    .bresp_i  (m_axi_bresp_i),
    .bvalid_i (m_axi_bvalid_i),
    .bready_i (m_axi_bready_o),
    .arid_i   (m_axi_arid_o),
    .araddr_i (m_axi_araddr_o),
    .arlen_i  (m_axi_arlen_o),
    .arsize_i (m_axi_arsize_o),
    .arburst_i(m_axi_arburst_o),
    .arcache_i(m_axi_arcache_o),
    .arprot_i (m_axi_arprot_o),
    .arlock_i (m_axi_arlock_o),
    .arqos_i  (m_axi_arqos_o),
    .arvalid_i(m_axi_arvalid_o),
    .arready_i(m_axi_arready_i),
    .rid_i    (m_axi_rid_i),
    .rdata_i  (m_axi_rdata_i),
    .rresp_i  (m_axi_rresp_i),
    .rlast_i  (m_axi_rlast_i),
    .rvalid_i (m_axi_rvalid_i),
    .rready_i (m_axi_rready_o)
);

bind hce_rdma hce_hs_chk #(
    .WIDTH($bits(cmd_i))
) u_cmd_hs_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(cmd_valid_i),
    .ready_i(cmd_ready_o),
    .data_i (cmd_i)
);

bind hce_rdma hce_hs_chk #(
    .WIDTH($bits(ar_o))
) u_ar_hs_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(ar_valid_o),
    .ready_i(ar_ready_i),
    .data_i (ar_o)
);

bind hce_rdma_out hce_hs_chk #(
    .WIDTH($bits(out_meta_o) + AXI_DATA_W)
) u_out_hs_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(out_valid_o),
    .ready_i(out_ready_i),
    .data_i ({out_meta_o, out_data_o})
);

bind hce_wdma hce_hs_chk #(
    .WIDTH($bits(out_i))
) u_word_hs_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(out_valid_i),
    .ready_i(out_ready_o),
    .data_i (out_i)
);

bind hce_wdma hce_hs_chk #(
    .WIDTH($bits(aw_o))
) u_aw_hs_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(aw_valid_o),
    .ready_i(aw_ready_i),
    .data_i (aw_o)
);

bind hce_wdma hce_hs_chk #(
    .WIDTH(AXI_DATA_W + BEAT_BYTES + 1)
) u_w_hs_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(w_valid_o),
    .ready_i(w_ready_i),
    .data_i ({w_data_o, w_strb_o, w_last_o})
);

// The port mux routes one B per cycle: a data and a spill BRESP never arrive together.
bind hce_wdma hce_onehot_chk #(
    .N(2)
) u_b_mutex_chk (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (1'b0),
    .vec_i ({spill_b_valid_i, b_valid_i})
);

bind hce_wdma hce_hs_chk #(
    .WIDTH($bits(job_cpl_o))
) u_cpl_hs_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(job_cpl_valid_o),
    .ready_i(job_cpl_ready_i),
    .data_i (job_cpl_o)
);

bind hce_cplw hce_hs_chk #(
    .WIDTH($bits(dcpl_i))
) u_dcpl_hs_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(dcpl_valid_i),
    .ready_i(dcpl_ready_o),
    .data_i (dcpl_i)
);

bind hce_cplw hce_hs_chk #(
    .WIDTH($bits(aw_o))
) u_aw_hs_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(aw_valid_o),
    .ready_i(aw_ready_i),
    .data_i (aw_o)
);

bind hce_cplw hce_hs_chk #(
    .WIDTH(AXI_DATA_W + BEAT_BYTES + 1)
) u_w_hs_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(w_valid_o),
    .ready_i(w_ready_i),
    .data_i ({w_data_o, w_strb_o, w_last_o})
);

bind hce_cplw hce_hs_chk #(
    .WIDTH($bits(err_rec_o))
) u_err_hs_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(err_rec_valid_o),
    .ready_i(err_rec_ready_i),
    .data_i (err_rec_o)
);

bind hce_axi_mux hce_hs_chk #(
    .WIDTH($bits(data_r_o) + AXI_DATA_W)
) u_data_r_hs_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(data_r_valid_o),
    .ready_i(data_r_ready_i),
    .data_i ({data_r_o, data_r_data_o})
);

bind hce_axi_mux hce_hs_chk #(
    .WIDTH($bits(desc_r_o) + AXI_DATA_W)
) u_desc_r_hs_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(desc_r_valid_o),
    .ready_i(desc_r_ready_i),
    .data_i ({desc_r_o, desc_r_data_o})
);

bind hce_axi_mux hce_hs_chk #(
    .WIDTH($bits(spill_r_o) + AXI_DATA_W)
) u_spill_r_hs_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(spill_r_valid_o),
    .ready_i(spill_r_ready_i),
    .data_i ({spill_r_o, spill_r_data_o})
);

bind hce_axi_mux hce_hs_chk #(
    .WIDTH($bits(data_b_o))
) u_data_b_hs_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(data_b_valid_o),
    .ready_i(data_b_ready_i),
    .data_i (data_b_o)
);

bind hce_axi_mux hce_hs_chk #(
    .WIDTH($bits(cpl_b_o))
) u_cpl_b_hs_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(cpl_b_valid_o),
    .ready_i(cpl_b_ready_i),
    .data_i (cpl_b_o)
);

bind hce_axi_mux hce_hs_chk #(
    .WIDTH($bits(spill_b_o))
) u_spill_b_hs_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(spill_b_valid_o),
    .ready_i(spill_b_ready_i),
    .data_i (spill_b_o)
);
