// hce_qm_bind: binds the protocol checkers into the queue manager and the CSR block.
// Function : queue manager: handshake hold and payload stability on desc_ar, desc_r, job,
//            dcpl and eng_abort; the AXI4 manager checker on the descriptor read channel
//            (INCR, full width, <= 16 beats, inside 4 KiB, R in AR order per ID; the burst
//            attributes are the constants the port mux adds; write channels tied off);
//            one-hot grants, grants only to candidates and bounded waiting of the launch
//            arbiter; the launch FIFO never offered a word while full; a buffer-bypass grant
//            only with no buffer read in flight and only for the queue whose descriptor
//            completes (at most one bypass head); the launch credits, the
//            job-id pool and each queue's launch-stage counts stay within their bounds (an id
//            is never handed out twice or returned twice); no grant of a queue while its ring
//            reset is pending. CSR block: the AXI4-Lite subordinate checker on s_axil,
//            handshake checks on csr_req, csr_rsp and key_load. FIFOs, skid buffers and
//            arbiters inside are covered by the common-cell binds.
// Latency  : none (assertions only).
// Handshake: none. Compile with the design, dv/assert/assert.f, hce_axi4_mgr_chk.sv,
//            hce_axil_chk.sv and this file.

bind hce_qm hce_hs_chk #(
    .WIDTH($bits(desc_ar_o))
) u_desc_ar_hs_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(desc_ar_valid_o),
    .ready_i(desc_ar_ready_i),
    .data_i (desc_ar_o)
);

bind hce_qm hce_hs_chk #(
    .WIDTH($bits(desc_r_i) + AXI_DATA_W)
) u_desc_r_hs_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(desc_r_valid_i),
    .ready_i(desc_r_ready_o),
    .data_i ({desc_r_i, desc_r_data_i})
);

bind hce_qm hce_hs_chk #(
    .WIDTH($bits(job_o))
) u_job_hs_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(job_valid_o),
    .ready_i(job_ready_i),
    .data_i (job_o)
);

bind hce_qm hce_hs_chk #(
    .WIDTH($bits(dcpl_o))
) u_dcpl_hs_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(dcpl_valid_o),
    .ready_i(dcpl_ready_i),
    .data_i (dcpl_o)
);

bind hce_qm hce_hs_chk #(
    .WIDTH(NUM_QUEUES)
) u_eng_abort_hs_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(eng_abort_valid_o),
    .ready_i(eng_abort_ready_i),
    .data_i (eng_abort_mask_o)
);

bind hce_qm hce_axi4_mgr_chk #(
    .AXI_DATA_W(AXI_DATA_W)
) u_desc_axi_chk (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .awid_i   ('0),
    .awaddr_i ('0),
    .awlen_i  ('0),
    .awsize_i ('0),
    .awburst_i('0),
    .awcache_i(4'b0011),
    .awprot_i (3'b000),
    .awlock_i (1'b0),
    .awqos_i  (4'b0000),
    .awvalid_i(1'b0),
    .awready_i(1'b0),
    .wdata_i  ('0),
    .wstrb_i  ('0),
    .wlast_i  (1'b0),
    .wvalid_i (1'b0),
    .wready_i (1'b0),
    .bid_i    ('0),
    .bresp_i  ('0),
    .bvalid_i (1'b0),
    .bready_i (1'b0),
    .arid_i   (desc_ar_o.id),
    .araddr_i (desc_ar_o.addr),
    .arlen_i  (desc_ar_o.len),
    .arsize_i (desc_ar_o.size),
    .arburst_i(2'b01),
    .arcache_i(4'b0011),
    .arprot_i (3'b000),
    .arlock_i (1'b0),
    .arqos_i  (4'b0000),
    .arvalid_i(desc_ar_valid_o),
    .arready_i(desc_ar_ready_i),
    .rid_i    (desc_r_i.id),
    .rdata_i  (desc_r_data_i),
    .rresp_i  (desc_r_i.resp),
    .rlast_i  (desc_r_i.last),
    .rvalid_i (desc_r_valid_i),
    .rready_i (desc_r_ready_o)
);

// A grant of the inline requester (INLINE_EN) grants no queue.
bind hce_qm_launch hce_onehot_chk #(
    .N(NUM_QUEUES)
) u_grant_onehot_chk (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (grant_fire && !inl_fire),
    .vec_i (grant_o)
);

// The round-robin wait bound holds among the candidates of each pick (requesters with credit,
// or every requester at a round start); on the request port the arbiter is work-conserving (a
// grant in every cycle with a request) and a requester waits at most for the rest of the round
// (the others' weights) and one round-robin pass of the next.
bind hce_qm_arb hce_onehot_chk #(
    .N(N)
) u_gnt_onehot_chk (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (|cand),
    .vec_i (gnt_o)
);

bind hce_qm_arb hce_arb_chk #(
    .N       (N),
    .MAX_WAIT(N - 1)
) u_arb_chk (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .req_i   (cand),
    .gnt_i   (gnt_o),
    .accept_i(accept_i)
);

bind hce_qm_arb hce_arb_chk #(
    .N       (N),
    .MAX_WAIT(N * (1 << WEIGHT_W))
) u_arb_req_chk (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .req_i   (req_i),
    .gnt_i   (gnt_o),
    .accept_i(accept_i)
);

bind hce_qm_queue hce_credit_chk #(
    .MAX(STAGE_DEPTH)
) u_stage_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .take_i (grant_i),
    .give_i (pop_i),
    .count_i(STAGE_W'(STAGE_DEPTH) - stage_q)
);

bind hce_qm_queue hce_credit_chk #(
    .MAX(STAGE_DEPTH)
) u_counted_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .take_i (grant_i && !aborting_q),
    .give_i (pop_counted_i),
    .count_i(STAGE_W'(STAGE_DEPTH) - cnt_q)
);

// A queue's ring reset is pending from its disable until it is done, also when the enable is
// set again before: no grant of the queue meanwhile.
bind hce_qm_queue hce_onehot_chk #(
    .N(2)
) u_reset_grant_chk (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (1'b0),
    .vec_i ({grant_i, reset_pend_q})
);

bind hce_qm_launch hce_fifo_chk #(
    .DEPTH(OUT_DEPTH),
    .MODEL(1'b1)
) u_launch_fifo_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (fifo_push),
    .pop_i  (out_pop),
    .full_i (!fifo_in_ready),
    .empty_i(!out_valid)
);

// Buffer bypass: a bypass grant only while no buffer read is in flight (so at most one entry
// reaches the FIFO input per cycle, in grant order), and only to the queue of the descriptor
// whose last beat is being written (the queue the bypass side information is taken from).
bind hce_qm_launch hce_onehot_chk #(
    .N(2)
) u_byp_order_chk (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (1'b0),
    .vec_i ({byp_fire, valid_s1_q || valid_s2_q})
);

bind hce_qm_fetch hce_onehot_chk #(
    .N(NUM_QUEUES)
) u_byp_head_chk (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (1'b0),
    .vec_i (head_byp_o)
);

bind hce_qm_fetch hce_onehot_chk #(
    .N(1)
) u_byp_queue_chk (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (|head_byp_o),
    .vec_i (head_byp_o[byp_queue_o])
);

bind hce_qm_launch hce_credit_chk #(
    .MAX(OUT_DEPTH)
) u_launch_credit_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .take_i (grant_fire),
    .give_i (out_pop),
    .count_i(CREDIT_W'(OUT_DEPTH) - credit_q)
);

bind hce_qm_launch hce_credit_chk #(
    .MAX(DISPATCH_WINDOW)
) u_job_id_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .take_i (job_fire),
    .give_i (cw_job_free_valid_i),
    .count_i($clog2(DISPATCH_WINDOW + 1)'($countones(id_free_q) + 32'(next_id_valid_q)))
);

// The AXI4-Lite port follows the port reset (aresetn only): its transactions outlive an
// engine-domain reset of the registers.
bind hce_csr hce_axil_chk #(
    .ADDR_W(CSR_ADDR_W)
) u_axil_chk (
    .clk_i    (clk_i),
    .rst_ni   (port_rst_ni),
    .awvalid_i(s_axil_awvalid_i),
    .awready_i(s_axil_awready_o),
    .awaddr_i (s_axil_awaddr_i),
    .awprot_i (s_axil_awprot_i),
    .wvalid_i (s_axil_wvalid_i),
    .wready_i (s_axil_wready_o),
    .wdata_i  (s_axil_wdata_i),
    .wstrb_i  (s_axil_wstrb_i),
    .bvalid_i (s_axil_bvalid_o),
    .bready_i (s_axil_bready_i),
    .bresp_i  (s_axil_bresp_o),
    .arvalid_i(s_axil_arvalid_i),
    .arready_i(s_axil_arready_o),
    .araddr_i (s_axil_araddr_i),
    .arprot_i (s_axil_arprot_i),
    .rvalid_i (s_axil_rvalid_o),
    .rready_i (s_axil_rready_i),
    .rdata_i  (s_axil_rdata_o),
    .rresp_i  (s_axil_rresp_o)
);

bind hce_csr hce_hs_chk #(
    .WIDTH($bits(csr_req_o))
) u_csr_req_hs_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(csr_req_valid_o),
    .ready_i(csr_req_ready_i),
    .data_i (csr_req_o)
);

bind hce_csr hce_hs_chk #(
    .WIDTH($bits(csr_rsp_i))
) u_csr_rsp_hs_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(csr_rsp_valid_i),
    .ready_i(csr_rsp_ready_o),
    .data_i (csr_rsp_i)
);

bind hce_csr hce_hs_chk #(
    .WIDTH($bits(key_load_o))
) u_key_load_hs_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(key_load_valid_o),
    .ready_i(key_load_ready_i),
    .data_i (key_load_o)
);
