// tb_hce_csr: test harness of hce_csr for cocotbext-axi.
// Function : renames the AXI4-Lite port to the s_axil_* names without direction suffix that
//            cocotbext-axi's AxiLiteBus expects; every other port of hce_csr is passed through
//            under its own name; per-queue arrays are packed here so that the testbench sees
//            flat vectors.
// Latency  : none (wiring only).
// Handshake: that of hce_csr.
module tb_hce_csr
  import hce_pkg::*;
#(
    parameter int unsigned NUM_QUEUES         = 8,
    parameter int unsigned NUM_CORES          = 4,
    parameter int unsigned NUM_CONTEXTS       = 64,
    parameter int unsigned NUM_KEYS           = 16,
    parameter int unsigned AXI_DATA_W         = 128,
    parameter int unsigned RD_OUTSTANDING     = 16,
    parameter int unsigned RD_BUF_BYTES       = 4096,
    parameter int unsigned WR_OUTSTANDING     = 8,
    parameter int unsigned PREFETCH_PER_QUEUE = 4,
    parameter int unsigned TREE_STACK_ENTRIES = 64,
    parameter int unsigned DISPATCH_WINDOW    = 16,
    parameter bit          VERIFY             = 0
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                                              port_rst_ni,
    input  logic                                              rst_ack_i,
    // AXI4-Lite
    input  logic                                              s_axil_awvalid,
    output logic                                              s_axil_awready,
    input  logic            [ CSR_ADDR_W-1:0]                 s_axil_awaddr,
    input  logic            [            2:0]                 s_axil_awprot,
    input  logic                                              s_axil_wvalid,
    output logic                                              s_axil_wready,
    input  logic            [           31:0]                 s_axil_wdata,
    input  logic            [            3:0]                 s_axil_wstrb,
    output logic                                              s_axil_bvalid,
    input  logic                                              s_axil_bready,
    output logic            [            1:0]                 s_axil_bresp,
    input  logic                                              s_axil_arvalid,
    output logic                                              s_axil_arready,
    input  logic            [ CSR_ADDR_W-1:0]                 s_axil_araddr,
    input  logic            [            2:0]                 s_axil_arprot,
    output logic                                              s_axil_rvalid,
    input  logic                                              s_axil_rready,
    output logic            [           31:0]                 s_axil_rdata,
    output logic            [            1:0]                 s_axil_rresp,
    // Queue manager
    output hce_qcfg_t       [ NUM_QUEUES-1:0]                 qcfg_o,
    output logic            [ NUM_QUEUES-1:0]                 sq_tail_wr_o,
    output logic            [ NUM_QUEUES-1:0]                 cq_head_wr_o,
    output logic            [ NUM_QUEUES-1:0]                 restart_o,
    output logic            [ NUM_QUEUES-1:0]                 abort_o,
    output logic                                              eng_enable_o,
    output hce_vfy_cfg_t                                      vfy_cfg_o,
    input  logic            [ NUM_QUEUES-1:0][RING_IDX_W-1:0] sq_head_i,
    input  logic            [ NUM_QUEUES-1:0]                 halted_i,
    input  logic            [ NUM_QUEUES-1:0][           7:0] inflight_i,
    input  logic                                              idle_i,
    // Completion writer
    input  logic            [ NUM_QUEUES-1:0][RING_IDX_W-1:0] cq_tail_i,
    input  logic            [ NUM_QUEUES-1:0]                 cq_irq_i,
    input  logic                                              cpl_done_valid_i,
    input  logic            [      QID_W-1:0]                 cpl_done_queue_i,
    input  logic                                              cpl_err_valid_i,
    input  logic            [      QID_W-1:0]                 cpl_err_queue_i,
    input  logic                                              err_rec_valid_i,
    output logic                                              err_rec_ready_o,
    input  hce_err_rec_t                                      err_rec_i,
    // CSR crossing
    output logic                                              csr_req_valid_o,
    input  logic                                              csr_req_ready_i,
    output hce_csr_req_t                                      csr_req_o,
    input  logic                                              csr_rsp_valid_i,
    output logic                                              csr_rsp_ready_o,
    input  hce_csr_rsp_t                                      csr_rsp_i,
    // Key load
    output logic                                              key_load_valid_o,
    input  logic                                              key_load_ready_i,
    output hce_key_load_t                                     key_load_o,
    // Interrupts
    output logic            [ NUM_QUEUES-1:0]                 irq_cq_o,
    output logic                                              irq_err_o,
    // RAS
    input  hce_ecc_evt_t                                      rdbuf_evt_i,
    input  hce_ecc_evt_t                                      descbuf_evt_i,
    input  logic                                              rdbuf_scrub_valid_i,
    input  logic            [           15:0]                 rdbuf_scrub_addr_i,
    input  logic                                              descbuf_scrub_valid_i,
    input  logic            [           15:0]                 descbuf_scrub_addr_i,
    input  logic                                              ras_evt_valid_i,
    output logic                                              ras_evt_ready_o,
    input  hce_ras_evt_t                                      ras_evt_i,
    output hce_ecc_inj_t    [NUM_RAM_IDS-1:0]                 inj_o,
    input  logic            [NUM_RAM_IDS-1:0]                 inj_fired_i,
    output hce_scrub_ctrl_t                                   scrub_o,
    // Security locks
    input  logic                                              inj_en_i,
    output logic                                              inj_lock_o,
    output logic                                              key_csr_lock_o,
    input  logic                                              key_refused_i
);

  // hce_csr's per-queue ports are arrays of queues; the harness ports are packed vectors.
  hce_qcfg_t                  qcfg_u    [NUM_QUEUES];
  logic      [RING_IDX_W-1:0] sq_head_u [NUM_QUEUES];
  logic      [           7:0] inflight_u[NUM_QUEUES];
  logic      [RING_IDX_W-1:0] cq_tail_u [NUM_QUEUES];

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : gen_queue
    assign qcfg_o[q]     = qcfg_u[q];
    assign sq_head_u[q]  = sq_head_i[q];
    assign inflight_u[q] = inflight_i[q];
    assign cq_tail_u[q]  = cq_tail_i[q];
  end

  hce_csr #(
      .NUM_QUEUES        (NUM_QUEUES),
      .NUM_CORES         (NUM_CORES),
      .NUM_CONTEXTS      (NUM_CONTEXTS),
      .NUM_KEYS          (NUM_KEYS),
      .AXI_DATA_W        (AXI_DATA_W),
      .RD_OUTSTANDING    (RD_OUTSTANDING),
      .RD_BUF_BYTES      (RD_BUF_BYTES),
      .WR_OUTSTANDING    (WR_OUTSTANDING),
      .PREFETCH_PER_QUEUE(PREFETCH_PER_QUEUE),
      .TREE_STACK_ENTRIES(TREE_STACK_ENTRIES),
      .DISPATCH_WINDOW   (DISPATCH_WINDOW),
      .VERIFY            (VERIFY)
  ) u_csr (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .port_rst_ni          (port_rst_ni),
      .rst_ack_i            (rst_ack_i),
      .s_axil_awvalid_i     (s_axil_awvalid),
      .s_axil_awready_o     (s_axil_awready),
      .s_axil_awaddr_i      (s_axil_awaddr),
      .s_axil_awprot_i      (s_axil_awprot),
      .s_axil_wvalid_i      (s_axil_wvalid),
      .s_axil_wready_o      (s_axil_wready),
      .s_axil_wdata_i       (s_axil_wdata),
      .s_axil_wstrb_i       (s_axil_wstrb),
      .s_axil_bvalid_o      (s_axil_bvalid),
      .s_axil_bready_i      (s_axil_bready),
      .s_axil_bresp_o       (s_axil_bresp),
      .s_axil_arvalid_i     (s_axil_arvalid),
      .s_axil_arready_o     (s_axil_arready),
      .s_axil_araddr_i      (s_axil_araddr),
      .s_axil_arprot_i      (s_axil_arprot),
      .s_axil_rvalid_o      (s_axil_rvalid),
      .s_axil_rready_i      (s_axil_rready),
      .s_axil_rdata_o       (s_axil_rdata),
      .s_axil_rresp_o       (s_axil_rresp),
      .qcfg_o               (qcfg_u),
      .sq_tail_wr_o         (sq_tail_wr_o),
      .cq_head_wr_o         (cq_head_wr_o),
      .restart_o            (restart_o),
      .abort_o              (abort_o),
      .eng_enable_o         (eng_enable_o),
      .vfy_cfg_o            (vfy_cfg_o),
      .sq_head_i            (sq_head_u),
      .halted_i             (halted_i),
      .inflight_i           (inflight_u),
      .idle_i               (idle_i),
      .cq_tail_i            (cq_tail_u),
      .cq_irq_i             (cq_irq_i),
      .cpl_done_valid_i     (cpl_done_valid_i),
      .cpl_done_queue_i     (cpl_done_queue_i),
      .cpl_err_valid_i      (cpl_err_valid_i),
      .cpl_err_queue_i      (cpl_err_queue_i),
      .err_rec_valid_i      (err_rec_valid_i),
      .err_rec_ready_o      (err_rec_ready_o),
      .err_rec_i            (err_rec_i),
      .csr_req_valid_o      (csr_req_valid_o),
      .csr_req_ready_i      (csr_req_ready_i),
      .csr_req_o            (csr_req_o),
      .csr_rsp_valid_i      (csr_rsp_valid_i),
      .csr_rsp_ready_o      (csr_rsp_ready_o),
      .csr_rsp_i            (csr_rsp_i),
      .key_load_valid_o     (key_load_valid_o),
      .key_load_ready_i     (key_load_ready_i),
      .key_load_o           (key_load_o),
      .irq_cq_o             (irq_cq_o),
      .irq_err_o            (irq_err_o),
      .rdbuf_evt_i          (rdbuf_evt_i),
      .descbuf_evt_i        (descbuf_evt_i),
      .rdbuf_scrub_valid_i  (rdbuf_scrub_valid_i),
      .rdbuf_scrub_addr_i   (rdbuf_scrub_addr_i),
      .descbuf_scrub_valid_i(descbuf_scrub_valid_i),
      .descbuf_scrub_addr_i (descbuf_scrub_addr_i),
      .ras_evt_valid_i      (ras_evt_valid_i),
      .ras_evt_ready_o      (ras_evt_ready_o),
      .ras_evt_i            (ras_evt_i),
      .inj_o                (inj_o),
      .inj_fired_i          (inj_fired_i),
      .scrub_o              (scrub_o),
      .inj_en_i             (inj_en_i),
      .ent_evt_i            (1'b0),                   // no masked Keccak in this bench
      .inj_lock_o           (inj_lock_o),
      .key_csr_lock_o       (key_csr_lock_o),
      .key_refused_i        (key_refused_i),
      // Inline stream (INLINE_EN = 0 here: tied off; the top-level inline suite runs it)
      .inl_prof_o           (),
      .inl_enable_o         (),
      .inl_flush_o          (),
      .inl_flush_busy_i     (1'b0),
      .inl_pkt_cnt_i        ('0),
      .inl_free_bytes_i     ('0),
      .inl_cnt_pkt_i        (1'b0),
      .inl_cnt_tid_err_i    (1'b0),
      .inl_cnt_tl_i         (1'b0),
      .inl_cnt_poison_i     (1'b0),
      .inl_rec_valid_i      (1'b0),
      .inl_rec_i            ('0),
      .inl_rec_stream_i     (1'b0),
      .pktbuf_evt_i         ('0),
      .pktbuf_scrub_valid_i (1'b0),
      .pktbuf_scrub_addr_i  ('0)
  );

endmodule
