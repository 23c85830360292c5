// hce_wdma_tb: cocotb harness of the write path (write DMA, completion writer, AXI port mux).
// Function : hce_wdma feeds the mux's data write client, hce_cplw its completion client; the
//            spill write client is idle (spill bursts leave on the data client with class
//            IDC_SPILL IDs, their B comes back through the mux's spill B port); the three read
//            clients are driven by the testbench.
//            Payload structs and per-queue arrays are flat vectors for the Python testbench.
//            The mux carries the bound AXI4 manager checker.
// Latency  : none added.
// Handshake: those of the units.
module hce_wdma_tb
  import hce_pkg::*;
  import hce_dma_pkg::*;
#(
    parameter int unsigned AXI_DATA_W = 128,
    parameter int unsigned WR_OUTSTANDING = 8,
    parameter int unsigned NUM_QUEUES = 8,
    parameter int unsigned DISPATCH_WINDOW = 16,
    localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8,
    localparam int unsigned ERR_W = $bits(hce_err_rec_t)
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Port guard: in guard mode the units' reset follows the guard's acknowledge (hce_reset)
    input  logic                             guard_mode_i,
    input  logic                             port_req_i,
    output logic                             port_ack_o,
    // Output words
    input  logic                             out_valid_i,
    output logic                             out_ready_o,
    input  logic                             out_kind_i,
    input  logic [             JOB_ID_W-1:0] out_job_i,
    input  logic [               WORD_W-1:0] out_data_i,
    input  logic [                      3:0] out_nbytes_i,
    input  logic                             out_burst_end_i,
    input  logic                             out_spill_i,
    input  logic                             out_spill_hdr_i,
    input  logic [                      7:0] out_status_i,
    input  logic [                     15:0] out_detail_i,
    // Spill BRESPs taken per core (core c in slice c)
    output logic [          MAX_CORES*8-1:0] spill_done_cnt_o,
    output logic [          MAX_CORES*3-1:0] spill_ret_gray_o,     // 3 bits (SPILL_RET_W) each
    output logic [           MAX_WINDOW-1:0] rew_done_tgl_o,
    // Job table write
    input  logic                             jt_wr_valid_i,
    input  logic [             JOB_ID_W-1:0] jt_wr_job_id_i,
    input  logic [                QID_W-1:0] jt_queue_i,
    input  logic [                     15:0] jt_sq_idx_i,
    input  logic [                TAG_W-1:0] jt_tag_i,
    input  logic [               ADDR_W-1:0] jt_dst_i,
    input  logic [                LEN_W-1:0] jt_out_len_i,
    input  logic                             jt_irq_i,
    // Direct completions
    input  logic                             dcpl_valid_i,
    output logic                             dcpl_ready_o,
    input  logic [                QID_W-1:0] dcpl_queue_i,
    input  logic [                     15:0] dcpl_sq_idx_i,
    input  logic [                TAG_W-1:0] dcpl_tag_i,
    input  logic [                      7:0] dcpl_status_i,
    input  logic [                     15:0] dcpl_detail_i,
    // Queue configuration, queue q in slice q
    input  logic [    NUM_QUEUES*ADDR_W-1:0] cq_base_i,
    input  logic [         NUM_QUEUES*4-1:0] cq_log2_i,
    input  logic [           NUM_QUEUES-1:0] q_enable_i,
    input  logic [           NUM_QUEUES-1:0] q_restart_i,
    // Ring state and events
    output logic [NUM_QUEUES*RING_IDX_W-1:0] cq_tail_o,
    output logic                             cw_job_free_valid_o,
    output logic [             JOB_ID_W-1:0] cw_job_free_id_o,
    output logic                             cw_cpl_done_valid_o,
    output logic [                QID_W-1:0] cw_cpl_done_queue_o,
    output logic                             cw_err_valid_o,
    output logic [                QID_W-1:0] cw_err_queue_o,
    output logic                             cw_halt_valid_o,
    output logic [                QID_W-1:0] cw_halt_queue_o,
    output logic [           NUM_QUEUES-1:0] cq_irq_o,
    output logic                             err_rec_valid_o,
    input  logic                             err_rec_ready_i,
    output logic [                ERR_W-1:0] err_rec_o,
    // AXI4 manager write channels
    output logic [             AXI_ID_W-1:0] m_axi_awid_o,
    output logic [               ADDR_W-1:0] m_axi_awaddr_o,
    output logic [            AXI_LEN_W-1:0] m_axi_awlen_o,
    output logic [                      2:0] m_axi_awsize_o,
    output logic [                      1:0] m_axi_awburst_o,
    output logic                             m_axi_awvalid_o,
    input  logic                             m_axi_awready_i,
    output logic [           AXI_DATA_W-1:0] m_axi_wdata_o,
    output logic [           BEAT_BYTES-1:0] m_axi_wstrb_o,
    output logic                             m_axi_wlast_o,
    output logic                             m_axi_wvalid_o,
    input  logic                             m_axi_wready_i,
    input  logic [             AXI_ID_W-1:0] m_axi_bid_i,
    input  logic [                      1:0] m_axi_bresp_i,
    input  logic                             m_axi_bvalid_i,
    output logic                             m_axi_bready_o,
    // Read clients of the mux (0 data, 1 descriptor, 2 spill), client c in slice c
    input  logic [                      2:0] rc_ar_valid_i,
    output logic [                      2:0] rc_ar_ready_o,
    input  logic [           3*AXI_ID_W-1:0] rc_ar_id_i,
    input  logic [             3*ADDR_W-1:0] rc_ar_addr_i,
    input  logic [          3*AXI_LEN_W-1:0] rc_ar_len_i,
    output logic [                      2:0] rc_r_valid_o,
    input  logic [                      2:0] rc_r_ready_i,
    output logic [             AXI_ID_W-1:0] rc_r_id_o,
    output logic [                      1:0] rc_r_resp_o,
    output logic                             rc_r_last_o,
    output logic [           AXI_DATA_W-1:0] rc_r_data_o,
    // AXI4 manager read channels
    output logic [             AXI_ID_W-1:0] m_axi_arid_o,
    output logic [               ADDR_W-1:0] m_axi_araddr_o,
    output logic [            AXI_LEN_W-1:0] m_axi_arlen_o,
    output logic [                      2:0] m_axi_arsize_o,
    output logic                             m_axi_arvalid_o,
    input  logic                             m_axi_arready_i,
    input  logic [             AXI_ID_W-1:0] m_axi_rid_i,
    input  logic [           AXI_DATA_W-1:0] m_axi_rdata_i,
    input  logic [                      1:0] m_axi_rresp_i,
    input  logic                             m_axi_rlast_i,
    input  logic                             m_axi_rvalid_i,
    output logic                             m_axi_rready_o
);

  // Read clients: R side channels are the same wires for every client (only valid differs),
  // so the first client's copy is the one brought out.
  hce_axi_ax_t                  rc_ar    [3];
  hce_axi_r_t                   rc_r     [3];
  logic        [AXI_DATA_W-1:0] rc_r_data[3];

  for (genvar c = 0; c < 3; c++) begin : gen_rc
    assign rc_ar[c].id   = rc_ar_id_i[c*AXI_ID_W+:AXI_ID_W];
    assign rc_ar[c].addr = rc_ar_addr_i[c*ADDR_W+:ADDR_W];
    assign rc_ar[c].len  = rc_ar_len_i[c*AXI_LEN_W+:AXI_LEN_W];
    assign rc_ar[c].size = 3'($clog2(AXI_DATA_W / 8));
  end

  assign rc_r_id_o   = rc_r[0].id;
  assign rc_r_resp_o = rc_r[0].resp;
  assign rc_r_last_o = rc_r[0].last;
  assign rc_r_data_o = rc_r_data[0];

  logic unused_rc;
  assign unused_rc = ^{rc_r[1], rc_r[2], rc_r_data[1], rc_r_data[2]};

  hce_out_word_t                    out_word;
  hce_jt_entry_t                    jt_entry;
  hce_direct_cpl_t                  dcpl;
  hce_qcfg_t                        qcfg     [NUM_QUEUES];
  logic            [RING_IDX_W-1:0] cq_tail  [NUM_QUEUES];
  hce_err_rec_t                     err_rec;

  assign out_word.kind      = hce_out_kind_e'(out_kind_i);
  assign out_word.job_id    = out_job_i;
  assign out_word.data      = out_data_i;
  assign out_word.nbytes    = out_nbytes_i;
  assign out_word.burst_end = out_burst_end_i;
  assign out_word.spill     = out_spill_i;
  assign out_word.spill_hdr = out_spill_hdr_i;
  assign out_word.status    = hce_status_e'(out_status_i);
  assign out_word.detail    = out_detail_i;

  assign jt_entry.queue     = jt_queue_i;
  assign jt_entry.sq_idx    = jt_sq_idx_i;
  assign jt_entry.tag       = jt_tag_i;
  assign jt_entry.dst_addr  = jt_dst_i;
  assign jt_entry.out_len   = jt_out_len_i;
  assign jt_entry.irq       = jt_irq_i;

  assign dcpl.queue         = dcpl_queue_i;
  assign dcpl.sq_idx        = dcpl_sq_idx_i;
  assign dcpl.tag           = dcpl_tag_i;
  assign dcpl.status        = hce_status_e'(dcpl_status_i);
  assign dcpl.detail        = dcpl_detail_i;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : gen_q
    always_comb begin
      qcfg[q]         = '0;
      qcfg[q].cq_base = cq_base_i[q*ADDR_W+:ADDR_W];
      qcfg[q].cq_log2 = cq_log2_i[q*4+:4];
      qcfg[q].enable  = q_enable_i[q];
    end
    assign cq_tail_o[q*RING_IDX_W+:RING_IDX_W] = cq_tail[q];
  end

  assign err_rec_o = err_rec;
  assign spill_done_cnt_o = spill_done_cnt;
  assign spill_ret_gray_o = spill_ret_gray;

  // Write DMA <-> mux data client
  logic                               d_aw_valid;
  logic                               d_aw_ready;
  hce_axi_ax_t                        d_aw;
  logic                               d_w_valid;
  logic                               d_w_ready;
  logic         [AXI_DATA_W-1:0]      d_w_data;
  logic         [BEAT_BYTES-1:0]      d_w_strb;
  logic                               d_w_last;
  logic                               d_b_valid;
  logic                               d_b_ready;
  hce_axi_b_t                         d_b;
  logic                               s_b_valid;
  logic                               s_b_ready;
  hce_axi_b_t                         s_b;
  logic         [ MAX_CORES-1:0][7:0] spill_done_cnt;
  logic         [ MAX_CORES-1:0][2:0] spill_ret_gray;
  // Completion writer <-> mux completion client
  logic                               c_aw_valid;
  logic                               c_aw_ready;
  hce_axi_ax_t                        c_aw;
  logic                               c_w_valid;
  logic                               c_w_ready;
  logic         [AXI_DATA_W-1:0]      c_w_data;
  logic         [BEAT_BYTES-1:0]      c_w_strb;
  logic                               c_w_last;
  logic                               c_b_valid;
  logic                               c_b_ready;
  hce_axi_b_t                         c_b;
  // Write DMA -> completion writer
  logic                               jc_valid;
  logic                               jc_ready;
  hce_job_cpl_t                       jc;

  // Time-zero guard: with random initial values the simulator may see a clock edge with rst_ni
  // high before the testbench drives it; the units stay in reset until rst_ni was seen low.
  logic                               tb_rst_seen;
  logic                               dut_rst_n;
  initial tb_rst_seen = 1'b0;
  // A set-only flag of the testbench, not design logic.
  // verilator lint_off LATCH
  always @(rst_ni) if (!rst_ni) tb_rst_seen = 1'b1;
  // verilator lint_on LATCH
  assign dut_rst_n = rst_ni & tb_rst_seen;

  // Units' reset: the port reset alone, or in guard mode also the guard's acknowledge through a
  // reset synchronizer, as hce_reset builds the aclk-domain reset.
  logic guard_rst_n;
  logic unit_rst_n;

  hce_rst_sync #(
      .N_IN(2)
  ) u_guard_rst (
      .clk_i  (clk_i),
      .arst_ni({!(guard_mode_i && port_ack_o), dut_rst_n}),
      .rst_no (guard_rst_n)
  );

  assign unit_rst_n = guard_mode_i ? guard_rst_n : dut_rst_n;

  hce_wdma #(
      .AXI_DATA_W     (AXI_DATA_W),
      .WR_OUTSTANDING (WR_OUTSTANDING),
      .DISPATCH_WINDOW(DISPATCH_WINDOW),
      .NUM_CORES      (MAX_CORES)
  ) u_wdma (
      .clk_i           (clk_i),
      .rst_ni          (unit_rst_n),
      .out_valid_i     (out_valid_i),
      .out_ready_o     (out_ready_o),
      .out_i           (out_word),
      .jt_wr_valid_i   (jt_wr_valid_i),
      .jt_wr_job_id_i  (jt_wr_job_id_i),
      .jt_wr_entry_i   (jt_entry),
      .aw_valid_o      (d_aw_valid),
      .aw_ready_i      (d_aw_ready),
      .aw_o            (d_aw),
      .w_valid_o       (d_w_valid),
      .w_ready_i       (d_w_ready),
      .w_data_o        (d_w_data),
      .w_strb_o        (d_w_strb),
      .w_last_o        (d_w_last),
      .b_valid_i       (d_b_valid),
      .b_ready_o       (d_b_ready),
      .b_i             (d_b),
      .spill_b_valid_i (s_b_valid),
      .spill_b_ready_o (s_b_ready),
      .spill_b_i       (s_b),
      .spill_done_cnt_o(spill_done_cnt),
      .spill_ret_gray_o(spill_ret_gray),
      .rew_done_tgl_o  (rew_done_tgl_o),
      .job_cpl_valid_o (jc_valid),
      .job_cpl_ready_i (jc_ready),
      .job_cpl_o       (jc)
  );

  hce_cplw #(
      .AXI_DATA_W     (AXI_DATA_W),
      .NUM_QUEUES     (NUM_QUEUES),
      .DISPATCH_WINDOW(DISPATCH_WINDOW)
  ) u_cplw (
      .clk_i              (clk_i),
      .rst_ni             (unit_rst_n),
      .job_cpl_valid_i    (jc_valid),
      .job_cpl_ready_o    (jc_ready),
      .job_cpl_i          (jc),
      .dcpl_valid_i       (dcpl_valid_i),
      .dcpl_ready_o       (dcpl_ready_o),
      .dcpl_i             (dcpl),
      .qcfg_i             (qcfg),
      .restart_i          (q_restart_i),
      .aw_valid_o         (c_aw_valid),
      .aw_ready_i         (c_aw_ready),
      .aw_o               (c_aw),
      .w_valid_o          (c_w_valid),
      .w_ready_i          (c_w_ready),
      .w_data_o           (c_w_data),
      .w_strb_o           (c_w_strb),
      .w_last_o           (c_w_last),
      .b_valid_i          (c_b_valid),
      .b_ready_o          (c_b_ready),
      .b_i                (c_b),
      .cq_tail_o          (cq_tail),
      .cw_job_free_valid_o(cw_job_free_valid_o),
      .cw_job_free_id_o   (cw_job_free_id_o),
      .cw_cpl_done_valid_o(cw_cpl_done_valid_o),
      .cw_cpl_done_queue_o(cw_cpl_done_queue_o),
      .cw_err_valid_o     (cw_err_valid_o),
      .cw_err_queue_o     (cw_err_queue_o),
      .cw_halt_valid_o    (cw_halt_valid_o),
      .cw_halt_queue_o    (cw_halt_queue_o),
      .cq_irq_o           (cq_irq_o),
      .err_rec_valid_o    (err_rec_valid_o),
      .err_rec_ready_i    (err_rec_ready_i),
      .err_rec_o          (err_rec)
  );

  hce_axi_mux #(
      .AXI_DATA_W    (AXI_DATA_W),
      .WR_OUTSTANDING(WR_OUTSTANDING),
      .NUM_QUEUES    (NUM_QUEUES)
  ) u_mux (
      .clk_i           (clk_i),
      .rst_ni          (unit_rst_n),
      .port_rst_ni     (dut_rst_n),
      .port_req_i      (port_req_i),
      .port_ack_o      (port_ack_o),
      .data_ar_valid_i (rc_ar_valid_i[0]),
      .data_ar_ready_o (rc_ar_ready_o[0]),
      .data_ar_i       (rc_ar[0]),
      .data_r_valid_o  (rc_r_valid_o[0]),
      .data_r_ready_i  (rc_r_ready_i[0]),
      .data_r_o        (rc_r[0]),
      .data_r_data_o   (rc_r_data[0]),
      .desc_ar_valid_i (rc_ar_valid_i[1]),
      .desc_ar_ready_o (rc_ar_ready_o[1]),
      .desc_ar_i       (rc_ar[1]),
      .desc_r_valid_o  (rc_r_valid_o[1]),
      .desc_r_ready_i  (rc_r_ready_i[1]),
      .desc_r_o        (rc_r[1]),
      .desc_r_data_o   (rc_r_data[1]),
      .spill_ar_valid_i(rc_ar_valid_i[2]),
      .spill_ar_ready_o(rc_ar_ready_o[2]),
      .spill_ar_i      (rc_ar[2]),
      .spill_r_valid_o (rc_r_valid_o[2]),
      .spill_r_ready_i (rc_r_ready_i[2]),
      .spill_r_o       (rc_r[2]),
      .spill_r_data_o  (rc_r_data[2]),
      .data_aw_valid_i (d_aw_valid),
      .data_aw_ready_o (d_aw_ready),
      .data_aw_i       (d_aw),
      .data_w_valid_i  (d_w_valid),
      .data_w_ready_o  (d_w_ready),
      .data_w_data_i   (d_w_data),
      .data_w_strb_i   (d_w_strb),
      .data_w_last_i   (d_w_last),
      .data_b_valid_o  (d_b_valid),
      .data_b_ready_i  (d_b_ready),
      .data_b_o        (d_b),
      .cpl_aw_valid_i  (c_aw_valid),
      .cpl_aw_ready_o  (c_aw_ready),
      .cpl_aw_i        (c_aw),
      .cpl_w_valid_i   (c_w_valid),
      .cpl_w_ready_o   (c_w_ready),
      .cpl_w_data_i    (c_w_data),
      .cpl_w_strb_i    (c_w_strb),
      .cpl_w_last_i    (c_w_last),
      .cpl_b_valid_o   (c_b_valid),
      .cpl_b_ready_i   (c_b_ready),
      .cpl_b_o         (c_b),
      .spill_aw_valid_i(1'b0),
      .spill_aw_ready_o(),
      .spill_aw_i      ('0),
      .spill_w_valid_i (1'b0),
      .spill_w_ready_o (),
      .spill_w_data_i  ('0),
      .spill_w_strb_i  ('0),
      .spill_w_last_i  (1'b0),
      .spill_b_valid_o (s_b_valid),
      .spill_b_ready_i (s_b_ready),
      .spill_b_o       (s_b),
      .m_axi_awid_o    (m_axi_awid_o),
      .m_axi_awaddr_o  (m_axi_awaddr_o),
      .m_axi_awlen_o   (m_axi_awlen_o),
      .m_axi_awsize_o  (m_axi_awsize_o),
      .m_axi_awburst_o (m_axi_awburst_o),
      .m_axi_awcache_o (),
      .m_axi_awprot_o  (),
      .m_axi_awlock_o  (),
      .m_axi_awqos_o   (),
      .m_axi_awvalid_o (m_axi_awvalid_o),
      .m_axi_awready_i (m_axi_awready_i),
      .m_axi_wdata_o   (m_axi_wdata_o),
      .m_axi_wstrb_o   (m_axi_wstrb_o),
      .m_axi_wlast_o   (m_axi_wlast_o),
      .m_axi_wvalid_o  (m_axi_wvalid_o),
      .m_axi_wready_i  (m_axi_wready_i),
      .m_axi_bid_i     (m_axi_bid_i),
      .m_axi_bresp_i   (m_axi_bresp_i),
      .m_axi_bvalid_i  (m_axi_bvalid_i),
      .m_axi_bready_o  (m_axi_bready_o),
      .m_axi_arid_o    (m_axi_arid_o),
      .m_axi_araddr_o  (m_axi_araddr_o),
      .m_axi_arlen_o   (m_axi_arlen_o),
      .m_axi_arsize_o  (m_axi_arsize_o),
      .m_axi_arburst_o (),
      .m_axi_arcache_o (),
      .m_axi_arprot_o  (),
      .m_axi_arlock_o  (),
      .m_axi_arqos_o   (),
      .m_axi_arvalid_o (m_axi_arvalid_o),
      .m_axi_arready_i (m_axi_arready_i),
      .m_axi_rid_i     (m_axi_rid_i),
      .m_axi_rdata_i   (m_axi_rdata_i),
      .m_axi_rresp_i   (m_axi_rresp_i),
      .m_axi_rlast_i   (m_axi_rlast_i),
      .m_axi_rvalid_i  (m_axi_rvalid_i),
      .m_axi_rready_o  (m_axi_rready_o)
  );

endmodule
