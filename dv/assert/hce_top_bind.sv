// hce_top_bind: protocol checkers bound into the Abacus-HCE top level.
// Function : the AXI4 manager checker on m_axi_* (with RREADY required whenever RVALID: every
//            read client accepts every beat) and the AXI4-Lite checker on s_axil_* (both in the
//            aclk domain, on the synchronized aclk reset), the valid/ready checker on the key
//            sideband port, the entropy port and each cluster's seed port, on the queue
//            manager's job and engine-abort channels into the engine command mux (in
//            hce_bus_top), on both sides of every scalar clock-domain
//            crossing at the ports of hce_cdc (engine commands, read commands, output words, CSR
//            requests and responses, RAS events) and on the dispatcher's status-word channel,
//            and the engine front-end checker hce_disp_chk (in hce_eng_top). The per-stream
//            read-data FIFOs are checked on both sides by the module-wide binds into
//            hce_async_fifo (hce_common_bind), as is every FIFO of hce_cdc a second time.
// Latency  : none (assertions only).
// Handshake: observes only. Compile with the design and assert.f.

bind hce_top hce_axi4_mgr_chk #(
    .AXI_DATA_W    (AXI_DATA_W),
    .ADDR_W        (hce_pkg::ADDR_W),
    .ID_W          (hce_pkg::AXI_ID_W),
    .RD_DATA_MAX   (RD_OUTSTANDING),
    .RD_DESC_MAX   (PREFETCH_PER_QUEUE * NUM_QUEUES),
    .RD_SPILL_MAX  (NUM_CORES),
    .WR_DATA_MAX   (WR_OUTSTANDING),
    .WR_CPL_MAX    (hce_dma_pkg::cpl_out_max(NUM_QUEUES)),
    .WR_SPILL_MAX  (NUM_CORES * hce_dma_pkg::SPILL_PER_CORE),
    .R_ALWAYS_READY(1'b1)
) u_m_axi_chk (
    .clk_i    (aclk),
    .rst_ni   (arst_port_n),
    .awid_i   (m_axi_awid),
    .awaddr_i (m_axi_awaddr),
    .awlen_i  (m_axi_awlen),
    .awsize_i (m_axi_awsize),
    .awburst_i(m_axi_awburst),
    .awcache_i(m_axi_awcache),
    .awprot_i (m_axi_awprot),
    .awlock_i (m_axi_awlock),
    .awqos_i  (m_axi_awqos),
    .awvalid_i(m_axi_awvalid),
    .awready_i(m_axi_awready),
    .wdata_i  (m_axi_wdata),
    .wstrb_i  (m_axi_wstrb),
    .wlast_i  (m_axi_wlast),
    .wvalid_i (m_axi_wvalid),
    .wready_i (m_axi_wready),
    .bid_i    (m_axi_bid),
    .bresp_i  (m_axi_bresp),
    .bvalid_i (m_axi_bvalid),
    .bready_i (m_axi_bready),
    .arid_i   (m_axi_arid),
    .araddr_i (m_axi_araddr),
    .arlen_i  (m_axi_arlen),
    .arsize_i (m_axi_arsize),
    .arburst_i(m_axi_arburst),
    .arcache_i(m_axi_arcache),
    .arprot_i (m_axi_arprot),
    .arlock_i (m_axi_arlock),
    .arqos_i  (m_axi_arqos),
    .arvalid_i(m_axi_arvalid),
    .arready_i(m_axi_arready),
    .rid_i    (m_axi_rid),
    .rdata_i  (m_axi_rdata),
    .rresp_i  (m_axi_rresp),
    .rlast_i  (m_axi_rlast),
    .rvalid_i (m_axi_rvalid),
    .rready_i (m_axi_rready)
);

bind hce_top hce_axil_chk #(
    .ADDR_W(hce_pkg::CSR_ADDR_W)
) u_s_axil_chk (
    .clk_i    (aclk),
    .rst_ni   (arst_port_n),
    .awvalid_i(s_axil_awvalid),
    .awready_i(s_axil_awready),
    .awaddr_i (s_axil_awaddr),
    .awprot_i (s_axil_awprot),
    .wvalid_i (s_axil_wvalid),
    .wready_i (s_axil_wready),
    .wdata_i  (s_axil_wdata),
    .wstrb_i  (s_axil_wstrb),
    .bvalid_i (s_axil_bvalid),
    .bready_i (s_axil_bready),
    .bresp_i  (s_axil_bresp),
    .arvalid_i(s_axil_arvalid),
    .arready_i(s_axil_arready),
    .araddr_i (s_axil_araddr),
    .arprot_i (s_axil_arprot),
    .rvalid_i (s_axil_rvalid),
    .rready_i (s_axil_rready),
    .rdata_i  (s_axil_rdata),
    .rresp_i  (s_axil_rresp)
);

// Key sideband port: the key manager holds its offer until key_ready_o.

bind hce_top hce_hs_chk #(
    .WIDTH(hce_pkg::KEY_ID_W + hce_pkg::KEY_W + hce_pkg::KEY_BYTES_W + 8 + 1)
) u_key_hs_chk (
    .clk_i  (aclk),
    .rst_ni (arst_n),
    .valid_i(key_valid_i),
    .ready_i(key_ready_o),
    .data_i ({key_slot_i, key_data_i, key_len_i, key_policy_i, key_zeroize_i})
);

// Entropy port (aclk; a build without MASKED_KECCAK holds ent_ready_o low).
bind hce_top hce_hs_chk #(
    .WIDTH(ENT_W)
) u_ent_chk (
    .clk_i  (aclk),
    .rst_ni (arst_n),
    .valid_i(ent_valid_i),
    .ready_i(ent_ready_o),
    .data_i (ent_data_i)
);

// PRNG seed words from the seed distribution into each cluster (eclk, the free-running clock:
// seed_valid_i wakes the cluster's gated clock).
bind hce_cluster hce_hs_chk #(
    .WIDTH(64)
) u_seed_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(seed_valid_i),
    .ready_i(seed_ready_o),
    .data_i (seed_i)
);

// Queue manager channels into the engine command mux (nets of the bus domain).

bind hce_bus_top hce_hs_chk #(
    .WIDTH($bits(hce_pkg::hce_job_t))
) u_qm_job_hs_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(qm_cmd_job_valid),
    .ready_i(cmd_qm_job_ready),
    .data_i (qm_cmd_job)
);

bind hce_bus_top hce_hs_chk #(
    .WIDTH(NUM_QUEUES)
) u_qm_abort_hs_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(qm_cmd_abort_valid),
    .ready_i(cmd_qm_abort_ready),
    .data_i (qm_cmd_abort_mask)
);

// Both sides of every scalar crossing, at the ports of hce_cdc.

bind hce_cdc hce_hs_chk #(
    .WIDTH($bits(hce_disp_pkg::hce_eng_cmd_t))
) u_cmd_wr_hs_chk (
    .clk_i  (aclk_i),
    .rst_ni (arst_ni),
    .valid_i(a_cmd_valid_i),
    .ready_i(a_cmd_ready_o),
    .data_i (a_cmd_i)
);

bind hce_cdc hce_hs_chk #(
    .WIDTH($bits(hce_disp_pkg::hce_eng_cmd_t))
) u_cmd_rd_hs_chk (
    .clk_i  (eclk_i),
    .rst_ni (erst_ni),
    .valid_i(e_cmd_valid_o),
    .ready_i(e_cmd_ready_i),
    .data_i (e_cmd_o)
);

bind hce_cdc hce_hs_chk #(
    .WIDTH($bits(hce_pkg::hce_rd_cmd_t))
) u_rd_cmd_wr_hs_chk (
    .clk_i  (eclk_i),
    .rst_ni (erst_ni),
    .valid_i(e_rd_cmd_valid_i),
    .ready_i(e_rd_cmd_ready_o),
    .data_i (e_rd_cmd_i)
);

bind hce_cdc hce_hs_chk #(
    .WIDTH($bits(hce_pkg::hce_rd_cmd_t))
) u_rd_cmd_rd_hs_chk (
    .clk_i  (aclk_i),
    .rst_ni (arst_ni),
    .valid_i(a_rd_cmd_valid_o),
    .ready_i(a_rd_cmd_ready_i),
    .data_i (a_rd_cmd_o)
);

bind hce_cdc hce_hs_chk #(
    .WIDTH($bits(hce_pkg::hce_out_word_t))
) u_out_wr_hs_chk (
    .clk_i  (eclk_i),
    .rst_ni (erst_ni),
    .valid_i(e_out_valid_i),
    .ready_i(e_out_ready_o),
    .data_i (e_out_i)
);

bind hce_cdc hce_hs_chk #(
    .WIDTH($bits(hce_pkg::hce_out_word_t))
) u_out_rd_hs_chk (
    .clk_i  (aclk_i),
    .rst_ni (arst_ni),
    .valid_i(a_out_valid_o),
    .ready_i(a_out_ready_i),
    .data_i (a_out_o)
);

bind hce_cdc hce_hs_chk #(
    .WIDTH($bits(hce_pkg::hce_csr_req_t))
) u_csr_req_wr_hs_chk (
    .clk_i  (aclk_i),
    .rst_ni (arst_ni),
    .valid_i(a_csr_req_valid_i),
    .ready_i(a_csr_req_ready_o),
    .data_i (a_csr_req_i)
);

bind hce_cdc hce_hs_chk #(
    .WIDTH($bits(hce_pkg::hce_csr_req_t))
) u_csr_req_rd_hs_chk (
    .clk_i  (eclk_i),
    .rst_ni (erst_ni),
    .valid_i(e_csr_req_valid_o),
    .ready_i(e_csr_req_ready_i),
    .data_i (e_csr_req_o)
);

bind hce_cdc hce_hs_chk #(
    .WIDTH($bits(hce_pkg::hce_csr_rsp_t))
) u_csr_rsp_wr_hs_chk (
    .clk_i  (eclk_i),
    .rst_ni (erst_ni),
    .valid_i(e_csr_rsp_valid_i),
    .ready_i(e_csr_rsp_ready_o),
    .data_i (e_csr_rsp_i)
);

bind hce_cdc hce_hs_chk #(
    .WIDTH($bits(hce_pkg::hce_csr_rsp_t))
) u_csr_rsp_rd_hs_chk (
    .clk_i  (aclk_i),
    .rst_ni (arst_ni),
    .valid_i(a_csr_rsp_valid_o),
    .ready_i(a_csr_rsp_ready_i),
    .data_i (a_csr_rsp_o)
);

bind hce_cdc hce_hs_chk #(
    .WIDTH($bits(hce_pkg::hce_ras_evt_t))
) u_ras_wr_hs_chk (
    .clk_i  (eclk_i),
    .rst_ni (erst_ni),
    .valid_i(e_ras_valid_i),
    .ready_i(e_ras_ready_o),
    .data_i (e_ras_i)
);

bind hce_cdc hce_hs_chk #(
    .WIDTH($bits(hce_pkg::hce_ras_evt_t))
) u_ras_rd_hs_chk (
    .clk_i  (aclk_i),
    .rst_ni (arst_ni),
    .valid_i(a_ras_valid_o),
    .ready_i(a_ras_ready_i),
    .data_i (a_ras_o)
);

// Status words of aborted jobs that never ran, from the dispatcher to the output arbiter.

bind hce_dispatcher hce_hs_chk #(
    .WIDTH($bits(hce_pkg::hce_out_word_t))
) u_sts_hs_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(sts_valid_o),
    .ready_i(sts_ready_i),
    .data_i (sts_o)
);

// Engine front end: job ids, window bookkeeping, core job offer, lane placement, retry events,
// residency hits, lane aborts, RAS event loss.

bind hce_eng_top hce_disp_chk #(
    .NUM_CORES      (NUM_CORES),
    .DISPATCH_WINDOW(DISPATCH_WINDOW),
    .NUM_CONTEXTS   (NUM_CONTEXTS),
    .TREE_JOBS      (TREE_JOBS),
    .VERIFY         (VERIFY)
) u_disp_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .cmd_valid_i(cmd_valid_i),
    .cmd_is_job_i(cmd_i.kind == hce_disp_pkg::ENG_CMD_JOB),
    .cmd_job_id_i(cmd_i.job.job_id),
    .done_valid_i(arb_disp_done_valid),
    .done_i(arb_disp_done),
    .win_valid_i(disp_regs_win_valid),
    .win_endable_i(u_dispatcher.u_win.ent_endable),
    .win_running_i(disp_regs_win_running),
    .win_count_i(disp_regs_win_count),
    .job_valid_i(disp_cl_job_valid),
    .job_ready_i(cl_disp_job_ready),
    .job_i(disp_cl_job),
    .lane_busy_i(cl_disp_lane_busy),
    .lane_assigned_i(disp_regs_lane_assigned),
    .pair_hold_i(u_dispatcher.u_sel.pair_hold_q),
    .abort_i(disp_cl_abort),
    .retry_evt_valid_i(disp_ras_retry_evt_valid),
    .retry_evt_i(disp_ras_retry_evt),
    .ctx_inval_valid_i(u_dispatcher.ctx_inval_valid_i),
    .ctx_inval_slot_i(u_dispatcher.ctx_inval_slot_i),
    .ctx_slot_valid_i(u_dispatcher.ctx_slot_valid_i),
    .sts_valid_i(disp_arb_sts_valid),
    .sts_ready_i(arb_disp_sts_ready),
    .sts_job_id_i(disp_arb_sts.job_id),
    // The key share-1 sources of a masked build fold into the last bit (any loss fails).
    .ras_drop_i({
      |ras_regs_drop[$bits(ras_regs_drop)-1:4*hce_pkg::MAX_CORES+4],
      ras_regs_drop[4*hce_pkg::MAX_CORES+3:0]
    })
);
