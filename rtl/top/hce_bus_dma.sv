// hce_bus_dma: DMA group of the bus clock domain: read DMA, write DMA, completion writer and
//              AXI port mux with its port guard.
// Function : the read DMA takes read commands from the read-command FIFO and hands each stream
//            its data (repacked into the packed per-stream ports of the crossing); the write DMA
//            takes output words and the queue manager's job-table writes; the completion writer
//            takes job and direct completions and reports to the queue manager and CSR block;
//            the AXI port mux joins their AXI clients onto the AXI4 manager port and serves the
//            engine reset request. Spill bursts leave through the write DMA's client (AWID class
//            IDC_SPILL, their B routed back to it) and spill reads through the read DMA, which
//            holds each until the write DMA's per-core spill_done_cnt allows it; the mux's own
//            spill clients are tied idle.
// Latency  : see the units; no register of its own on any path.
// Handshake: AXI4 on m_axi_*, valid/ready on every channel, pulses on the cw_* events and
//            cq_irq_o; port_req_i / port_ack_o as in hce_reset.
module hce_bus_dma
  import hce_pkg::*;
  import hce_dma_pkg::*;
#(
    parameter  int unsigned NUM_CORES          = 4,
    parameter  int unsigned NUM_QUEUES         = 8,
    parameter  int unsigned AXI_DATA_W         = 128,
    parameter  int unsigned RD_OUTSTANDING     = 16,
    parameter  int unsigned RD_BUF_BYTES       = 4096,
    parameter  int unsigned WR_OUTSTANDING     = 8,
    parameter  int unsigned PREFETCH_PER_QUEUE = 4,
    parameter  int unsigned DISPATCH_WINDOW    = 16,
    localparam int unsigned StrbW              = AXI_DATA_W / 8,
    localparam int unsigned NumStreams         = 2 * NUM_CORES
) (
    // aclk, the aclk-domain reset and the AXI4 manager port reset from hce_reset (active low)
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             port_rst_ni,
    // Port guard handshake with hce_reset (engine reset request, aclk)
    input  logic                                             port_req_i,
    output logic                                             port_ack_o,
    // AXI4 manager: write address
    output logic            [  AXI_ID_W-1:0]                 m_axi_awid_o,
    output logic            [    ADDR_W-1:0]                 m_axi_awaddr_o,
    output logic            [ AXI_LEN_W-1:0]                 m_axi_awlen_o,
    output logic            [           2:0]                 m_axi_awsize_o,
    output logic            [           1:0]                 m_axi_awburst_o,
    output logic                                             m_axi_awlock_o,
    output logic            [           3:0]                 m_axi_awcache_o,
    output logic            [           2:0]                 m_axi_awprot_o,
    output logic            [           3:0]                 m_axi_awqos_o,
    output logic                                             m_axi_awvalid_o,
    input  logic                                             m_axi_awready_i,
    // AXI4 manager: write data
    output logic            [AXI_DATA_W-1:0]                 m_axi_wdata_o,
    output logic            [     StrbW-1:0]                 m_axi_wstrb_o,
    output logic                                             m_axi_wlast_o,
    output logic                                             m_axi_wvalid_o,
    input  logic                                             m_axi_wready_i,
    // AXI4 manager: write response
    input  logic            [  AXI_ID_W-1:0]                 m_axi_bid_i,
    input  logic            [           1:0]                 m_axi_bresp_i,
    input  logic                                             m_axi_bvalid_i,
    output logic                                             m_axi_bready_o,
    // AXI4 manager: read address
    output logic            [  AXI_ID_W-1:0]                 m_axi_arid_o,
    output logic            [    ADDR_W-1:0]                 m_axi_araddr_o,
    output logic            [ AXI_LEN_W-1:0]                 m_axi_arlen_o,
    output logic            [           2:0]                 m_axi_arsize_o,
    output logic            [           1:0]                 m_axi_arburst_o,
    output logic                                             m_axi_arlock_o,
    output logic            [           3:0]                 m_axi_arcache_o,
    output logic            [           2:0]                 m_axi_arprot_o,
    output logic            [           3:0]                 m_axi_arqos_o,
    output logic                                             m_axi_arvalid_o,
    input  logic                                             m_axi_arready_i,
    // AXI4 manager: read data
    input  logic            [  AXI_ID_W-1:0]                 m_axi_rid_i,
    input  logic            [AXI_DATA_W-1:0]                 m_axi_rdata_i,
    input  logic            [           1:0]                 m_axi_rresp_i,
    input  logic                                             m_axi_rlast_i,
    input  logic                                             m_axi_rvalid_i,
    output logic                                             m_axi_rready_o,
    // Read commands from the read-command FIFO
    input  logic                                             rd_cmd_valid_i,
    output logic                                             rd_cmd_ready_o,
    input  hce_rd_cmd_t                                      rd_cmd_i,
    // Read data to the read-data FIFOs, one per stream
    output logic            [NumStreams-1:0]                 rd_valid_o,
    input  logic            [NumStreams-1:0]                 rd_ready_i,
    output hce_rd_meta_t    [NumStreams-1:0]                 rd_meta_o,
    output logic            [NumStreams-1:0][AXI_DATA_W-1:0] rd_data_o,
    // Output words from the output FIFO
    input  logic                                             out_valid_i,
    output logic                                             out_ready_o,
    input  hce_out_word_t                                    out_i,
    output logic            [MAX_WINDOW-1:0]                 rew_done_tgl_o,
    output hce_spill_cr_t   [ NUM_CORES-1:0]                 spill_ret_gray_o,
    // Queue manager: descriptor reads
    input  logic                                             desc_ar_valid_i,
    output logic                                             desc_ar_ready_o,
    input  hce_axi_ax_t                                      desc_ar_i,
    output logic                                             desc_r_valid_o,
    input  logic                                             desc_r_ready_i,
    output hce_axi_r_t                                       desc_r_o,
    output logic            [AXI_DATA_W-1:0]                 desc_r_data_o,
    // Queue manager: job-table writes and direct completions
    input  logic                                             jt_wr_valid_i,
    input  logic            [  JOB_ID_W-1:0]                 jt_wr_job_id_i,
    input  hce_jt_entry_t                                    jt_wr_entry_i,
    input  logic                                             dcpl_valid_i,
    output logic                                             dcpl_ready_o,
    input  hce_direct_cpl_t                                  dcpl_i,
    // Completion-writer events to the queue manager and the CSR block (pulses)
    output logic                                             cw_job_free_valid_o,
    output logic            [  JOB_ID_W-1:0]                 cw_job_free_id_o,
    output logic                                             cw_cpl_done_valid_o,
    output logic            [     QID_W-1:0]                 cw_cpl_done_queue_o,
    output logic                                             cw_err_valid_o,
    output logic            [     QID_W-1:0]                 cw_err_queue_o,
    output logic                                             cw_halt_valid_o,
    output logic            [     QID_W-1:0]                 cw_halt_queue_o,
    // CSR block: queue configuration, CQ tails, interrupts and the error log
    input  hce_qcfg_t                                        qcfg_i             [NUM_QUEUES],
    input  logic            [NUM_QUEUES-1:0]                 q_restart_i,
    output logic            [RING_IDX_W-1:0]                 cq_tail_o          [NUM_QUEUES],
    output logic            [NUM_QUEUES-1:0]                 cq_irq_o,
    output logic                                             err_rec_valid_o,
    input  logic                                             err_rec_ready_i,
    output hce_err_rec_t                                     err_rec_o,
    // CSR block: RAS of the read reorder buffer
    output hce_ecc_evt_t                                     rdbuf_evt_o,
    input  hce_ecc_inj_t                                     rdbuf_inj_i,
    output logic                                             rdbuf_inj_fired_o,
    input  hce_scrub_ctrl_t                                  scrub_i,
    output logic                                             rdbuf_scrub_valid_o,
    output logic            [          15:0]                 rdbuf_scrub_addr_o
);

  if (NUM_CORES < 1 || NUM_CORES > MAX_CORES) begin : gen_err_cores
    $error("hce_bus_dma: NUM_CORES must be 1..4");
  end
  if (NUM_QUEUES < 1 || NUM_QUEUES > MAX_QUEUES) begin : gen_err_queues
    $error("hce_bus_dma: NUM_QUEUES must be 1..8");
  end
  if (AXI_DATA_W != 64 && AXI_DATA_W != 128) begin : gen_err_data_w
    $error("hce_bus_dma: AXI_DATA_W must be 64 or 128");
  end

  // ---------------------------------------------------------------------------------------------
  // Read DMA
  // ---------------------------------------------------------------------------------------------
  logic                               rdma_mux_ar_valid;
  logic                               mux_rdma_ar_ready;
  hce_axi_ax_t                        rdma_mux_ar;
  logic                               mux_rdma_r_valid;
  logic                               rdma_mux_r_ready;
  hce_axi_r_t                         mux_rdma_r;
  logic         [AXI_DATA_W-1:0]      mux_rdma_r_data;
  hce_rd_meta_t                       rdma_rd_meta             [NumStreams];
  logic         [ NUM_CORES-1:0][7:0] wdma_rdma_spill_done_cnt;
  logic         [AXI_DATA_W-1:0]      rdma_rd_data             [NumStreams];

  hce_rdma #(
      .AXI_DATA_W    (AXI_DATA_W),
      .RD_OUTSTANDING(RD_OUTSTANDING),
      .RD_BUF_BYTES  (RD_BUF_BYTES),
      .NUM_CORES     (NUM_CORES)
  ) u_rdma (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cmd_valid_i        (rd_cmd_valid_i),
      .cmd_ready_o        (rd_cmd_ready_o),
      .cmd_i              (rd_cmd_i),
      .spill_done_cnt_i   (wdma_rdma_spill_done_cnt),
      .ar_valid_o         (rdma_mux_ar_valid),
      .ar_ready_i         (mux_rdma_ar_ready),
      .ar_o               (rdma_mux_ar),
      .r_valid_i          (mux_rdma_r_valid),
      .r_ready_o          (rdma_mux_r_ready),
      .r_i                (mux_rdma_r),
      .r_data_i           (mux_rdma_r_data),
      .out_valid_o        (rd_valid_o),
      .out_ready_i        (rd_ready_i),
      .out_meta_o         (rdma_rd_meta),
      .out_data_o         (rdma_rd_data),
      .evt_o              (rdbuf_evt_o),
      .inj_i              (rdbuf_inj_i),
      .inj_fired_o        (rdbuf_inj_fired_o),
      .scrub_i            (scrub_i),
      .scrub_uncorr_o     (rdbuf_scrub_valid_o),
      .scrub_uncorr_addr_o(rdbuf_scrub_addr_o)
  );

  for (genvar s = 0; s < NumStreams; s++) begin : gen_rd_stream
    assign rd_meta_o[s] = rdma_rd_meta[s];
    assign rd_data_o[s] = rdma_rd_data[s];
  end

  // ---------------------------------------------------------------------------------------------
  // Write DMA and completion writer
  // ---------------------------------------------------------------------------------------------
  logic                          wdma_mux_aw_valid;
  logic                          mux_wdma_aw_ready;
  hce_axi_ax_t                   wdma_mux_aw;
  logic                          wdma_mux_w_valid;
  logic                          mux_wdma_w_ready;
  logic         [AXI_DATA_W-1:0] wdma_mux_w_data;
  logic         [     StrbW-1:0] wdma_mux_w_strb;
  logic                          wdma_mux_w_last;
  logic                          mux_wdma_b_valid;
  logic                          wdma_mux_b_ready;
  hce_axi_b_t                    mux_wdma_b;
  logic                          mux_wdma_spill_b_valid;
  logic                          wdma_mux_spill_b_ready;
  hce_axi_b_t                    mux_wdma_spill_b;
  logic                          wdma_cplw_job_cpl_valid;
  logic                          cplw_wdma_job_cpl_ready;
  hce_job_cpl_t                  wdma_cplw_job_cpl;
  logic                          cplw_mux_aw_valid;
  logic                          mux_cplw_aw_ready;
  hce_axi_ax_t                   cplw_mux_aw;
  logic                          cplw_mux_w_valid;
  logic                          mux_cplw_w_ready;
  logic         [AXI_DATA_W-1:0] cplw_mux_w_data;
  logic         [     StrbW-1:0] cplw_mux_w_strb;
  logic                          cplw_mux_w_last;
  logic                          mux_cplw_b_valid;
  logic                          cplw_mux_b_ready;
  hce_axi_b_t                    mux_cplw_b;

  hce_wdma #(
      .AXI_DATA_W     (AXI_DATA_W),
      .WR_OUTSTANDING (WR_OUTSTANDING),
      .DISPATCH_WINDOW(DISPATCH_WINDOW),
      .NUM_CORES      (NUM_CORES)
  ) u_wdma (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .out_valid_i     (out_valid_i),
      .out_ready_o     (out_ready_o),
      .out_i           (out_i),
      .jt_wr_valid_i   (jt_wr_valid_i),
      .jt_wr_job_id_i  (jt_wr_job_id_i),
      .jt_wr_entry_i   (jt_wr_entry_i),
      .aw_valid_o      (wdma_mux_aw_valid),
      .aw_ready_i      (mux_wdma_aw_ready),
      .aw_o            (wdma_mux_aw),
      .w_valid_o       (wdma_mux_w_valid),
      .w_ready_i       (mux_wdma_w_ready),
      .w_data_o        (wdma_mux_w_data),
      .w_strb_o        (wdma_mux_w_strb),
      .w_last_o        (wdma_mux_w_last),
      .b_valid_i       (mux_wdma_b_valid),
      .b_ready_o       (wdma_mux_b_ready),
      .b_i             (mux_wdma_b),
      .spill_b_valid_i (mux_wdma_spill_b_valid),
      .spill_b_ready_o (wdma_mux_spill_b_ready),
      .spill_b_i       (mux_wdma_spill_b),
      .spill_done_cnt_o(wdma_rdma_spill_done_cnt),
      .rew_done_tgl_o  (rew_done_tgl_o),
      .spill_ret_gray_o(spill_ret_gray_o),
      .job_cpl_valid_o (wdma_cplw_job_cpl_valid),
      .job_cpl_ready_i (cplw_wdma_job_cpl_ready),
      .job_cpl_o       (wdma_cplw_job_cpl)
  );

  // Direct completions pass a register slice before the completion writer. The writer's
  // dcpl_ready depends on the AXI port mux's AW arbitration, which depends on the AW request
  // the writer builds from the direct completion: without the slice one combinational path
  // runs from the queue manager's launch FIFO through the writer and the mux back to the queue
  // manager's counters, longer than the aclk period at the slow corner. The slice gives the
  // queue manager registered ready and the writer registered valid and data, at one cycle of
  // latency on direct completions only.
  logic            dreg_cplw_dcpl_valid;
  logic            cplw_dreg_dcpl_ready;
  hce_direct_cpl_t dreg_cplw_dcpl;

  hce_skid_buf #(
      .WIDTH($bits(hce_direct_cpl_t))
  ) u_dcpl_reg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (dcpl_valid_i),
      .in_ready_o (dcpl_ready_o),
      .in_data_i  (dcpl_i),
      .out_valid_o(dreg_cplw_dcpl_valid),
      .out_ready_i(cplw_dreg_dcpl_ready),
      .out_data_o (dreg_cplw_dcpl)
  );

  hce_cplw #(
      .AXI_DATA_W     (AXI_DATA_W),
      .NUM_QUEUES     (NUM_QUEUES),
      .DISPATCH_WINDOW(DISPATCH_WINDOW)
  ) u_cplw (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .job_cpl_valid_i    (wdma_cplw_job_cpl_valid),
      .job_cpl_ready_o    (cplw_wdma_job_cpl_ready),
      .job_cpl_i          (wdma_cplw_job_cpl),
      .dcpl_valid_i       (dreg_cplw_dcpl_valid),
      .dcpl_ready_o       (cplw_dreg_dcpl_ready),
      .dcpl_i             (dreg_cplw_dcpl),
      .qcfg_i             (qcfg_i),
      .restart_i          (q_restart_i),
      .aw_valid_o         (cplw_mux_aw_valid),
      .aw_ready_i         (mux_cplw_aw_ready),
      .aw_o               (cplw_mux_aw),
      .w_valid_o          (cplw_mux_w_valid),
      .w_ready_i          (mux_cplw_w_ready),
      .w_data_o           (cplw_mux_w_data),
      .w_strb_o           (cplw_mux_w_strb),
      .w_last_o           (cplw_mux_w_last),
      .b_valid_i          (mux_cplw_b_valid),
      .b_ready_o          (cplw_mux_b_ready),
      .b_i                (mux_cplw_b),
      .cq_tail_o          (cq_tail_o),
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
      .err_rec_o          (err_rec_o)
  );

  // ---------------------------------------------------------------------------------------------
  // AXI port mux (spill AR and AW clients tied idle; spill B goes to the write DMA)
  // ---------------------------------------------------------------------------------------------
  hce_axi_mux #(
      .AXI_DATA_W        (AXI_DATA_W),
      .RD_OUTSTANDING    (RD_OUTSTANDING),
      .WR_OUTSTANDING    (WR_OUTSTANDING),
      .NUM_QUEUES        (NUM_QUEUES),
      .PREFETCH_PER_QUEUE(PREFETCH_PER_QUEUE),
      .NUM_CORES         (NUM_CORES)
  ) u_axi_mux (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .port_rst_ni     (port_rst_ni),
      .port_req_i      (port_req_i),
      .port_ack_o      (port_ack_o),
      .data_ar_valid_i (rdma_mux_ar_valid),
      .data_ar_ready_o (mux_rdma_ar_ready),
      .data_ar_i       (rdma_mux_ar),
      .data_r_valid_o  (mux_rdma_r_valid),
      .data_r_ready_i  (rdma_mux_r_ready),
      .data_r_o        (mux_rdma_r),
      .data_r_data_o   (mux_rdma_r_data),
      .desc_ar_valid_i (desc_ar_valid_i),
      .desc_ar_ready_o (desc_ar_ready_o),
      .desc_ar_i       (desc_ar_i),
      .desc_r_valid_o  (desc_r_valid_o),
      .desc_r_ready_i  (desc_r_ready_i),
      .desc_r_o        (desc_r_o),
      .desc_r_data_o   (desc_r_data_o),
      .spill_ar_valid_i(1'b0),
      .spill_ar_ready_o(),
      .spill_ar_i      ('0),
      .spill_r_valid_o (),
      .spill_r_ready_i (1'b1),
      .spill_r_o       (),
      .spill_r_data_o  (),
      .data_aw_valid_i (wdma_mux_aw_valid),
      .data_aw_ready_o (mux_wdma_aw_ready),
      .data_aw_i       (wdma_mux_aw),
      .data_w_valid_i  (wdma_mux_w_valid),
      .data_w_ready_o  (mux_wdma_w_ready),
      .data_w_data_i   (wdma_mux_w_data),
      .data_w_strb_i   (wdma_mux_w_strb),
      .data_w_last_i   (wdma_mux_w_last),
      .data_b_valid_o  (mux_wdma_b_valid),
      .data_b_ready_i  (wdma_mux_b_ready),
      .data_b_o        (mux_wdma_b),
      .cpl_aw_valid_i  (cplw_mux_aw_valid),
      .cpl_aw_ready_o  (mux_cplw_aw_ready),
      .cpl_aw_i        (cplw_mux_aw),
      .cpl_w_valid_i   (cplw_mux_w_valid),
      .cpl_w_ready_o   (mux_cplw_w_ready),
      .cpl_w_data_i    (cplw_mux_w_data),
      .cpl_w_strb_i    (cplw_mux_w_strb),
      .cpl_w_last_i    (cplw_mux_w_last),
      .cpl_b_valid_o   (mux_cplw_b_valid),
      .cpl_b_ready_i   (cplw_mux_b_ready),
      .cpl_b_o         (mux_cplw_b),
      .spill_aw_valid_i(1'b0),
      .spill_aw_ready_o(),
      .spill_aw_i      ('0),
      .spill_w_valid_i (1'b0),
      .spill_w_ready_o (),
      .spill_w_data_i  ('0),
      .spill_w_strb_i  ('0),
      .spill_w_last_i  (1'b0),
      .spill_b_valid_o (mux_wdma_spill_b_valid),
      .spill_b_ready_i (wdma_mux_spill_b_ready),
      .spill_b_o       (mux_wdma_spill_b),
      .m_axi_awid_o    (m_axi_awid_o),
      .m_axi_awaddr_o  (m_axi_awaddr_o),
      .m_axi_awlen_o   (m_axi_awlen_o),
      .m_axi_awsize_o  (m_axi_awsize_o),
      .m_axi_awburst_o (m_axi_awburst_o),
      .m_axi_awcache_o (m_axi_awcache_o),
      .m_axi_awprot_o  (m_axi_awprot_o),
      .m_axi_awlock_o  (m_axi_awlock_o),
      .m_axi_awqos_o   (m_axi_awqos_o),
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
      .m_axi_arburst_o (m_axi_arburst_o),
      .m_axi_arcache_o (m_axi_arcache_o),
      .m_axi_arprot_o  (m_axi_arprot_o),
      .m_axi_arlock_o  (m_axi_arlock_o),
      .m_axi_arqos_o   (m_axi_arqos_o),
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
