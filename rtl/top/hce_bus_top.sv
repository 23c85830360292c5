// hce_bus_top: the bus clock domain of Abacus-HCE (clk_i).
// Function : AXI4-Lite CSR block with the RAS unit, queue manager, engine command mux and the
//            DMA group (hce_bus_dma: read DMA, write DMA, completion writer, AXI port mux),
//            between the AXI ports and the aclk sides of the crossings in hce_cdc. The key-load
//            arbiter (hce_key_load_arb) takes the sideband key port and the CSR staging
//            register round-robin into the key-load FIFO; only the read reorder buffer, the
//            descriptor buffer and the packet buffer acknowledge an injection of the
//            bus-domain copy. INLINE_EN: the AXI4-Stream inline unit (hce_inline) on the
//            stream ports, with its registers in the CSR block; its jobs enter the queue
//            manager's arbiter, and hce_inline_route routes their read commands, read data and
//            output words between the crossings, the DMA group and the unit. The unit is
//            reset by the port reset and meets the engine-only reset through hce_inline_erst.
// Latency  : see the units; no register of its own on any path (the key-load arbiter is
//            combinational).
// Handshake: AXI4 on m_axi_*, AXI4-Lite on s_axil_*, AXI4-Stream on s_axis_*/m_axis_*,
//            valid/ready towards the crossings; interrupts are levels from the CSR block.
module hce_bus_top
  import hce_pkg::*;
  import hce_disp_pkg::*;
  import hce_dma_pkg::*;
  import hce_inline_pkg::*;
#(
    parameter  int unsigned NUM_CORES          = 4,
    parameter  int unsigned NUM_QUEUES         = 8,
    parameter  int unsigned NUM_CONTEXTS       = 64,
    parameter  int unsigned NUM_KEYS           = 16,
    parameter  int unsigned AXI_DATA_W         = 128,
    parameter  int unsigned RD_OUTSTANDING     = 16,
    parameter  int unsigned RD_BUF_BYTES       = 4096,
    parameter  int unsigned WR_OUTSTANDING     = 8,
    parameter  int unsigned PREFETCH_PER_QUEUE = 4,
    parameter  int unsigned TREE_STACK_ENTRIES = 64,
    parameter  int unsigned DISPATCH_WINDOW    = 16,
    localparam int unsigned StrbW              = AXI_DATA_W / 8,
    localparam int unsigned NumStreams         = 2 * NUM_CORES,

    parameter int unsigned SHA2_ROUNDS_PER_CYCLE = 1,  // SHA-2 rounds per round cycle, 1 or 2
    parameter bit VERIFY = 0,  // recomputation (queue policy, placement)
    parameter bit MASKED_KECCAK = 0,  // masked Keccak option (units/masking)
    // AXI4-Stream inline path (doc/units/inline.rst)
    parameter bit INLINE_EN = 0,
    parameter int unsigned INLINE_BUF_BYTES = 32768,
    parameter int unsigned INLINE_PKTS = 16
) (
    // aclk and the aclk-domain reset from hce_reset (active low)
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    // AXI4 manager port reset from hce_reset (aresetn only, active low)
    input  logic                                            port_rst_ni,
    // Port guard handshake with hce_reset (engine reset request, aclk)
    input  logic                                            port_req_i,
    output logic                                            port_ack_o,
    // AXI4 manager: write address
    output logic          [   AXI_ID_W-1:0]                 m_axi_awid_o,
    output logic          [     ADDR_W-1:0]                 m_axi_awaddr_o,
    output logic          [  AXI_LEN_W-1:0]                 m_axi_awlen_o,
    output logic          [            2:0]                 m_axi_awsize_o,
    output logic          [            1:0]                 m_axi_awburst_o,
    output logic                                            m_axi_awlock_o,
    output logic          [            3:0]                 m_axi_awcache_o,
    output logic          [            2:0]                 m_axi_awprot_o,
    output logic          [            3:0]                 m_axi_awqos_o,
    output logic                                            m_axi_awvalid_o,
    input  logic                                            m_axi_awready_i,
    // AXI4 manager: write data
    output logic          [ AXI_DATA_W-1:0]                 m_axi_wdata_o,
    output logic          [      StrbW-1:0]                 m_axi_wstrb_o,
    output logic                                            m_axi_wlast_o,
    output logic                                            m_axi_wvalid_o,
    input  logic                                            m_axi_wready_i,
    // AXI4 manager: write response
    input  logic          [   AXI_ID_W-1:0]                 m_axi_bid_i,
    input  logic          [            1:0]                 m_axi_bresp_i,
    input  logic                                            m_axi_bvalid_i,
    output logic                                            m_axi_bready_o,
    // AXI4 manager: read address
    output logic          [   AXI_ID_W-1:0]                 m_axi_arid_o,
    output logic          [     ADDR_W-1:0]                 m_axi_araddr_o,
    output logic          [  AXI_LEN_W-1:0]                 m_axi_arlen_o,
    output logic          [            2:0]                 m_axi_arsize_o,
    output logic          [            1:0]                 m_axi_arburst_o,
    output logic                                            m_axi_arlock_o,
    output logic          [            3:0]                 m_axi_arcache_o,
    output logic          [            2:0]                 m_axi_arprot_o,
    output logic          [            3:0]                 m_axi_arqos_o,
    output logic                                            m_axi_arvalid_o,
    input  logic                                            m_axi_arready_i,
    // AXI4 manager: read data
    input  logic          [   AXI_ID_W-1:0]                 m_axi_rid_i,
    input  logic          [ AXI_DATA_W-1:0]                 m_axi_rdata_i,
    input  logic          [            1:0]                 m_axi_rresp_i,
    input  logic                                            m_axi_rlast_i,
    input  logic                                            m_axi_rvalid_i,
    output logic                                            m_axi_rready_o,
    // AXI4-Lite subordinate
    input  logic          [ CSR_ADDR_W-1:0]                 s_axil_awaddr_i,
    input  logic          [            2:0]                 s_axil_awprot_i,
    input  logic                                            s_axil_awvalid_i,
    output logic                                            s_axil_awready_o,
    input  logic          [           31:0]                 s_axil_wdata_i,
    input  logic          [            3:0]                 s_axil_wstrb_i,
    input  logic                                            s_axil_wvalid_i,
    output logic                                            s_axil_wready_o,
    output logic          [            1:0]                 s_axil_bresp_o,
    output logic                                            s_axil_bvalid_o,
    input  logic                                            s_axil_bready_i,
    input  logic          [ CSR_ADDR_W-1:0]                 s_axil_araddr_i,
    input  logic          [            2:0]                 s_axil_arprot_i,
    input  logic                                            s_axil_arvalid_i,
    output logic                                            s_axil_arready_o,
    output logic          [           31:0]                 s_axil_rdata_o,
    output logic          [            1:0]                 s_axil_rresp_o,
    output logic                                            s_axil_rvalid_o,
    input  logic                                            s_axil_rready_i,
    // Engine commands to the job FIFO
    output logic                                            cmd_valid_o,
    input  logic                                            cmd_ready_i,
    output hce_eng_cmd_t                                    cmd_o,
    // Read commands from the read-command FIFO
    input  logic                                            rd_cmd_valid_i,
    output logic                                            rd_cmd_ready_o,
    input  hce_rd_cmd_t                                     rd_cmd_i,
    // Read data to the read-data FIFOs, one per stream
    output logic          [ NumStreams-1:0]                 rd_valid_o,
    input  logic          [ NumStreams-1:0]                 rd_ready_i,
    output hce_rd_meta_t  [ NumStreams-1:0]                 rd_meta_o,
    output logic          [ NumStreams-1:0][AXI_DATA_W-1:0] rd_data_o,
    // Output words from the output FIFO
    input  logic                                            out_valid_i,
    output logic                                            out_ready_o,
    input  hce_out_word_t                                   out_i,
    // Rewind done toggles of the write DMA, to the output arbiter through the crossing
    output logic          [ MAX_WINDOW-1:0]                 rew_done_tgl_o,
    // Spill credits returned (Gray count of spill BRESPs per core), to the output arbiter
    output hce_spill_cr_t [  NUM_CORES-1:0]                 spill_ret_gray_o,
    // CSR requests and responses through the CSR crossing
    output logic                                            csr_req_valid_o,
    input  logic                                            csr_req_ready_i,
    output hce_csr_req_t                                    csr_req_o,
    input  logic                                            csr_rsp_valid_i,
    output logic                                            csr_rsp_ready_o,
    input  hce_csr_rsp_t                                    csr_rsp_i,
    // Key sideband port (fields of hce_key_load_t) and the key-load FIFO
    input  logic                                            key_sb_valid_i,
    output logic                                            key_sb_ready_o,
    input  hce_key_load_t                                   key_sb_i,
    input  logic          [      KEY_W-1:0]                 key_sb_key1_i,
    output logic                                            key_load_valid_o,
    input  logic                                            key_load_ready_i,
    output hce_key_load_t                                   key_load_o,
    output logic          [      KEY_W-1:0]                 key_load_key1_o,
    // RAS events from the RAS event FIFO
    input  logic                                            ras_valid_i,
    output logic                                            ras_ready_o,
    input  hce_ras_evt_t                                    ras_i,
    // Interrupts (active high)
    output logic          [ NUM_QUEUES-1:0]                 irq_cq_o,
    output logic                                            irq_err_o,
    // Injection and key-load locks: inj_en_i synchronized in hce_cdc, INJ_LOCK to hce_cdc
    input  logic                                            inj_en_i,
    output logic                                            inj_lock_o,
    // ERR_CAUSE_ENTROPY event (masked Keccak, from the engine through hce_cdc)
    input  logic                                            ent_evt_i,
    // AXI4-Stream subordinate (inline path; tied off without INLINE_EN)
    input  logic                                            s_axis_tvalid_i,
    output logic                                            s_axis_tready_o,
    input  logic          [ AXI_DATA_W-1:0]                 s_axis_tdata_i,
    input  logic          [      StrbW-1:0]                 s_axis_tkeep_i,
    input  logic                                            s_axis_tlast_i,
    input  logic          [  INL_TID_W-1:0]                 s_axis_tid_i,
    // AXI4-Stream manager (inline path)
    output logic                                            m_axis_tvalid_o,
    input  logic                                            m_axis_tready_i,
    output logic          [ AXI_DATA_W-1:0]                 m_axis_tdata_o,
    output logic          [      StrbW-1:0]                 m_axis_tkeep_o,
    output logic                                            m_axis_tlast_o,
    output logic          [  INL_TID_W-1:0]                 m_axis_tid_o,
    output logic          [INL_TUSER_W-1:0]                 m_axis_tuser_o
);

  // ---------------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------------
  if (NUM_CORES < 1 || NUM_CORES > MAX_CORES) begin : gen_err_cores
    $error("hce_bus_top: NUM_CORES must be 1..4");
  end
  if (NUM_QUEUES < 1 || NUM_QUEUES > MAX_QUEUES) begin : gen_err_queues
    $error("hce_bus_top: NUM_QUEUES must be 1..8");
  end
  if (AXI_DATA_W != 64 && AXI_DATA_W != 128) begin : gen_err_data_w
    $error("hce_bus_top: AXI_DATA_W must be 64 or 128");
  end
  if (DISPATCH_WINDOW < 4 || DISPATCH_WINDOW > MAX_WINDOW) begin : gen_err_window
    $error("hce_bus_top: DISPATCH_WINDOW must be 4..16");
  end

  // ---------------------------------------------------------------------------------------------
  // CSR block (with the RAS unit)
  // ---------------------------------------------------------------------------------------------
  hce_qcfg_t                          csr_qcfg               [NUM_QUEUES];
  hce_vfy_cfg_t                       csr_qm_vfy_cfg;
  logic            [  NUM_QUEUES-1:0] csr_qm_sq_tail_wr;
  logic            [  NUM_QUEUES-1:0] csr_qm_cq_head_wr;
  logic            [  NUM_QUEUES-1:0] csr_qm_restart;
  logic            [  NUM_QUEUES-1:0] csr_qm_abort;
  logic                               csr_qm_eng_enable;
  logic            [  RING_IDX_W-1:0] qm_csr_sq_head         [NUM_QUEUES];
  logic            [  NUM_QUEUES-1:0] qm_csr_halted;
  logic            [             7:0] qm_csr_inflight        [NUM_QUEUES];
  logic                               qm_csr_idle;
  logic            [  RING_IDX_W-1:0] cplw_cq_tail           [NUM_QUEUES];
  logic            [  NUM_QUEUES-1:0] cplw_csr_cq_irq;
  logic                               cplw_csr_err_rec_valid;
  logic                               csr_cplw_err_rec_ready;
  hce_err_rec_t                       cplw_csr_err_rec;
  logic                               csr_key_load_valid;
  logic                               arb_csr_key_ready;
  hce_key_load_t                      csr_key_load;
  hce_ecc_evt_t                       rdma_csr_evt;
  hce_ecc_evt_t                       qm_csr_evt;
  hce_ecc_inj_t    [ NUM_RAM_IDS-1:0] csr_inj;
  logic            [ NUM_RAM_IDS-1:0] csr_inj_fired;
  hce_scrub_ctrl_t                    csr_scrub;
  logic                               rdma_csr_scrub_valid;
  logic            [            15:0] rdma_csr_scrub_addr;
  logic                               qm_csr_scrub_valid;
  logic            [            15:0] qm_csr_scrub_addr;
  logic                               cplw_qm_cpl_done_valid;
  logic            [       QID_W-1:0] cplw_qm_cpl_done_queue;
  logic                               cplw_qm_err_valid;
  logic            [       QID_W-1:0] cplw_qm_err_queue;
  logic                               qm_csr_inj_fired;
  logic                               rdma_csr_inj_fired;
  logic                               csr_arb_key_lock;
  logic                               arb_csr_key_refused;
  // Inline stream unit <-> CSR block
  hce_inl_prof_t   [INL_PROFILES-1:0] csr_inl_prof;
  logic                               csr_inl_enable;
  logic                               csr_inl_flush;
  logic                               inl_csr_flush_busy;
  logic            [             7:0] inl_csr_pkt_cnt;
  logic            [            31:0] inl_csr_free_bytes;
  logic                               inl_csr_cnt_pkt;
  logic                               inl_csr_cnt_tid_err;
  logic                               inl_csr_cnt_tl;
  logic                               inl_csr_cnt_poison;
  logic                               inl_csr_rec_valid;
  hce_err_rec_t                       inl_csr_rec;
  logic                               inl_csr_rec_stream;
  hce_ecc_evt_t                       inl_csr_evt;
  logic                               inl_csr_scrub_valid;
  logic            [            15:0] inl_csr_scrub_addr;
  logic                               inl_csr_inj_fired;

  hce_csr #(
      .SHA2_ROUNDS_PER_CYCLE(SHA2_ROUNDS_PER_CYCLE),
      .MASKED_KECCAK        (MASKED_KECCAK),
      .VERIFY               (VERIFY),
      .NUM_QUEUES           (NUM_QUEUES),
      .NUM_CORES            (NUM_CORES),
      .NUM_CONTEXTS         (NUM_CONTEXTS),
      .NUM_KEYS             (NUM_KEYS),
      .AXI_DATA_W           (AXI_DATA_W),
      .RD_OUTSTANDING       (RD_OUTSTANDING),
      .RD_BUF_BYTES         (RD_BUF_BYTES),
      .WR_OUTSTANDING       (WR_OUTSTANDING),
      .PREFETCH_PER_QUEUE   (PREFETCH_PER_QUEUE),
      .TREE_STACK_ENTRIES   (TREE_STACK_ENTRIES),
      .DISPATCH_WINDOW      (DISPATCH_WINDOW),
      .INLINE_EN            (INLINE_EN)
  ) u_csr (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .port_rst_ni          (port_rst_ni),
      .rst_ack_i            (port_ack_o),
      .s_axil_awvalid_i     (s_axil_awvalid_i),
      .s_axil_awready_o     (s_axil_awready_o),
      .s_axil_awaddr_i      (s_axil_awaddr_i),
      .s_axil_awprot_i      (s_axil_awprot_i),
      .s_axil_wvalid_i      (s_axil_wvalid_i),
      .s_axil_wready_o      (s_axil_wready_o),
      .s_axil_wdata_i       (s_axil_wdata_i),
      .s_axil_wstrb_i       (s_axil_wstrb_i),
      .s_axil_bvalid_o      (s_axil_bvalid_o),
      .s_axil_bready_i      (s_axil_bready_i),
      .s_axil_bresp_o       (s_axil_bresp_o),
      .s_axil_arvalid_i     (s_axil_arvalid_i),
      .s_axil_arready_o     (s_axil_arready_o),
      .s_axil_araddr_i      (s_axil_araddr_i),
      .s_axil_arprot_i      (s_axil_arprot_i),
      .s_axil_rvalid_o      (s_axil_rvalid_o),
      .s_axil_rready_i      (s_axil_rready_i),
      .s_axil_rdata_o       (s_axil_rdata_o),
      .s_axil_rresp_o       (s_axil_rresp_o),
      .qcfg_o               (csr_qcfg),
      .vfy_cfg_o            (csr_qm_vfy_cfg),
      .sq_tail_wr_o         (csr_qm_sq_tail_wr),
      .cq_head_wr_o         (csr_qm_cq_head_wr),
      .restart_o            (csr_qm_restart),
      .abort_o              (csr_qm_abort),
      .eng_enable_o         (csr_qm_eng_enable),
      .sq_head_i            (qm_csr_sq_head),
      .halted_i             (qm_csr_halted),
      .inflight_i           (qm_csr_inflight),
      .idle_i               (qm_csr_idle),
      .cq_tail_i            (cplw_cq_tail),
      .cq_irq_i             (cplw_csr_cq_irq),
      .cpl_done_valid_i     (cplw_qm_cpl_done_valid),
      .cpl_done_queue_i     (cplw_qm_cpl_done_queue),
      .cpl_err_valid_i      (cplw_qm_err_valid),
      .cpl_err_queue_i      (cplw_qm_err_queue),
      .err_rec_valid_i      (cplw_csr_err_rec_valid),
      .err_rec_ready_o      (csr_cplw_err_rec_ready),
      .err_rec_i            (cplw_csr_err_rec),
      .csr_req_valid_o      (csr_req_valid_o),
      .csr_req_ready_i      (csr_req_ready_i),
      .csr_req_o            (csr_req_o),
      .csr_rsp_valid_i      (csr_rsp_valid_i),
      .csr_rsp_ready_o      (csr_rsp_ready_o),
      .csr_rsp_i            (csr_rsp_i),
      .key_load_valid_o     (csr_key_load_valid),
      .key_load_ready_i     (arb_csr_key_ready),
      .key_load_o           (csr_key_load),
      .irq_cq_o             (irq_cq_o),
      .irq_err_o            (irq_err_o),
      .rdbuf_evt_i          (rdma_csr_evt),
      .descbuf_evt_i        (qm_csr_evt),
      .rdbuf_scrub_valid_i  (rdma_csr_scrub_valid),
      .rdbuf_scrub_addr_i   (rdma_csr_scrub_addr),
      .descbuf_scrub_valid_i(qm_csr_scrub_valid),
      .descbuf_scrub_addr_i (qm_csr_scrub_addr),
      .ras_evt_valid_i      (ras_valid_i),
      .ras_evt_ready_o      (ras_ready_o),
      .ras_evt_i            (ras_i),
      .inj_o                (csr_inj),
      .inj_fired_i          (csr_inj_fired),
      .inj_en_i             (inj_en_i),
      .ent_evt_i            (ent_evt_i),
      .inj_lock_o           (inj_lock_o),
      .key_csr_lock_o       (csr_arb_key_lock),
      .key_refused_i        (arb_csr_key_refused),
      .scrub_o              (csr_scrub),
      .inl_prof_o           (csr_inl_prof),
      .inl_enable_o         (csr_inl_enable),
      .inl_flush_o          (csr_inl_flush),
      .inl_flush_busy_i     (inl_csr_flush_busy),
      .inl_pkt_cnt_i        (inl_csr_pkt_cnt),
      .inl_free_bytes_i     (inl_csr_free_bytes),
      .inl_cnt_pkt_i        (inl_csr_cnt_pkt),
      .inl_cnt_tid_err_i    (inl_csr_cnt_tid_err),
      .inl_cnt_tl_i         (inl_csr_cnt_tl),
      .inl_cnt_poison_i     (inl_csr_cnt_poison),
      .inl_rec_valid_i      (inl_csr_rec_valid),
      .inl_rec_i            (inl_csr_rec),
      .inl_rec_stream_i     (inl_csr_rec_stream),
      .pktbuf_evt_i         (inl_csr_evt),
      .pktbuf_scrub_valid_i (inl_csr_scrub_valid),
      .pktbuf_scrub_addr_i  (inl_csr_scrub_addr)
  );

  // The bus-domain copy of REG_INJECT arms only the two aclk RAMs; the engine-domain targets
  // are armed and acknowledged by the engine copy (hce_eng_regs).
  localparam int unsigned RamRdBuf = 32'(RAM_RD_BUF);
  localparam int unsigned RamDescBuf = 32'(RAM_DESC_BUF);
  localparam int unsigned RamPktBuf = 32'(RAM_PKT_BUF);

  always_comb begin
    csr_inj_fired             = '0;
    csr_inj_fired[RamRdBuf]   = rdma_csr_inj_fired;
    csr_inj_fired[RamDescBuf] = qm_csr_inj_fired;
    csr_inj_fired[RamPktBuf]  = inl_csr_inj_fired;
  end

  // ---------------------------------------------------------------------------------------------
  // Queue manager
  // ---------------------------------------------------------------------------------------------
  logic                                             qm_mux_desc_ar_valid;
  logic                                             mux_qm_desc_ar_ready;
  hce_axi_ax_t                                      qm_mux_desc_ar;
  logic                                             mux_qm_desc_r_valid;
  logic                                             qm_mux_desc_r_ready;
  hce_axi_r_t                                       mux_qm_desc_r;
  logic            [AXI_DATA_W-1:0]                 mux_qm_desc_r_data;
  logic                                             qm_cmd_job_valid;
  logic                                             cmd_qm_job_ready;
  hce_job_t                                         qm_cmd_job;
  logic                                             qm_wdma_jt_wr_valid;
  logic            [  JOB_ID_W-1:0]                 qm_wdma_jt_wr_job_id;
  hce_jt_entry_t                                    qm_wdma_jt_wr_entry;
  logic                                             qm_cplw_dcpl_valid;
  logic                                             cplw_qm_dcpl_ready;
  hce_direct_cpl_t                                  qm_cplw_dcpl;
  logic                                             cplw_qm_job_free_valid;
  logic            [  JOB_ID_W-1:0]                 cplw_qm_job_free_id;
  logic                                             cplw_qm_halt_valid;
  logic            [     QID_W-1:0]                 cplw_qm_halt_queue;
  logic                                             qm_cmd_abort_valid;
  logic                                             cmd_qm_abort_ready;
  logic            [NUM_QUEUES-1:0]                 qm_cmd_abort_mask;
  // Inline job path (INLINE_EN; pass-through wires otherwise)
  logic                                             rte_qm_inl_valid;
  logic                                             qm_rte_inl_ready;
  logic            [           7:0]                 rte_qm_inl_weight;
  logic            [     QID_W-1:0]                 rte_qm_inl_queue;
  logic            [           4:0]                 rte_qm_inl_pkt;
  logic            [     LEN_W-1:0]                 rte_qm_inl_out_len;
  hce_desc_t                                        rte_qm_inl_desc;
  logic                                             qm_rte_jt_wr_inl;
  logic            [           4:0]                 qm_rte_jt_wr_pkt;
  logic                                             rte_dma_jt_wr_valid;
  logic                                             rte_qm_job_free_valid;
  logic            [  JOB_ID_W-1:0]                 rte_qm_job_free_id;
  logic                                             rte_dma_rd_cmd_valid;
  logic                                             dma_rte_rd_cmd_ready;
  logic            [NumStreams-1:0]                 dma_rte_rd_valid;
  logic            [NumStreams-1:0]                 rte_dma_rd_ready;
  hce_rd_meta_t    [NumStreams-1:0]                 dma_rte_rd_meta;
  logic            [NumStreams-1:0][AXI_DATA_W-1:0] dma_rte_rd_data;
  logic                                             rte_dma_out_valid;
  logic                                             dma_rte_out_ready;

  hce_qm #(
      .VERIFY            (VERIFY),
      .MASKED_KECCAK     (MASKED_KECCAK),
      .INLINE_EN         (INLINE_EN),
      .NUM_QUEUES        (NUM_QUEUES),
      .NUM_CONTEXTS      (NUM_CONTEXTS),
      .NUM_KEYS          (NUM_KEYS),
      .AXI_DATA_W        (AXI_DATA_W),
      .PREFETCH_PER_QUEUE(PREFETCH_PER_QUEUE),
      .DISPATCH_WINDOW   (DISPATCH_WINDOW)
  ) u_qm (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .qcfg_i             (csr_qcfg),
      .vfy_cfg_i          (csr_qm_vfy_cfg),
      .sq_tail_wr_i       (csr_qm_sq_tail_wr),
      .cq_head_wr_i       (csr_qm_cq_head_wr),
      .restart_i          (csr_qm_restart),
      .abort_i            (csr_qm_abort),
      .eng_enable_i       (csr_qm_eng_enable),
      .sq_head_o          (qm_csr_sq_head),
      .halted_o           (qm_csr_halted),
      .inflight_o         (qm_csr_inflight),
      .idle_o             (qm_csr_idle),
      .desc_ar_valid_o    (qm_mux_desc_ar_valid),
      .desc_ar_ready_i    (mux_qm_desc_ar_ready),
      .desc_ar_o          (qm_mux_desc_ar),
      .desc_r_valid_i     (mux_qm_desc_r_valid),
      .desc_r_ready_o     (qm_mux_desc_r_ready),
      .desc_r_i           (mux_qm_desc_r),
      .desc_r_data_i      (mux_qm_desc_r_data),
      .job_valid_o        (qm_cmd_job_valid),
      .job_ready_i        (cmd_qm_job_ready),
      .job_o              (qm_cmd_job),
      .jt_wr_valid_o      (qm_wdma_jt_wr_valid),
      .jt_wr_job_id_o     (qm_wdma_jt_wr_job_id),
      .jt_wr_entry_o      (qm_wdma_jt_wr_entry),
      .dcpl_valid_o       (qm_cplw_dcpl_valid),
      .dcpl_ready_i       (cplw_qm_dcpl_ready),
      .dcpl_o             (qm_cplw_dcpl),
      .cw_job_free_valid_i(rte_qm_job_free_valid),
      .cw_job_free_id_i   (rte_qm_job_free_id),
      .cw_cpl_done_valid_i(cplw_qm_cpl_done_valid),
      .cw_cpl_done_queue_i(cplw_qm_cpl_done_queue),
      .cw_err_valid_i     (cplw_qm_err_valid),
      .cw_err_queue_i     (cplw_qm_err_queue),
      .cw_halt_valid_i    (cplw_qm_halt_valid),
      .cw_halt_queue_i    (cplw_qm_halt_queue),
      .cq_tail_i          (cplw_cq_tail),
      .eng_abort_valid_o  (qm_cmd_abort_valid),
      .eng_abort_ready_i  (cmd_qm_abort_ready),
      .eng_abort_mask_o   (qm_cmd_abort_mask),
      .evt_o              (qm_csr_evt),
      .inj_i              (csr_inj[RamDescBuf]),
      .inj_fired_o        (qm_csr_inj_fired),
      .scrub_i            (csr_scrub),
      .scrub_uncorr_o     (qm_csr_scrub_valid),
      .scrub_uncorr_addr_o(qm_csr_scrub_addr),
      .inl_valid_i        (rte_qm_inl_valid),
      .inl_ready_o        (qm_rte_inl_ready),
      .inl_weight_i       (rte_qm_inl_weight),
      .inl_queue_i        (rte_qm_inl_queue),
      .inl_pkt_i          (rte_qm_inl_pkt),
      .inl_out_len_i      (rte_qm_inl_out_len),
      .inl_desc_i         (rte_qm_inl_desc),
      .jt_wr_inl_o        (qm_rte_jt_wr_inl),
      .jt_wr_pkt_o        (qm_rte_jt_wr_pkt)
  );

  // Launched jobs and engine aborts share the job FIFO, in the order the queue manager sent
  // them.

  hce_eng_cmd_mux #(
      .NUM_QUEUES(NUM_QUEUES)
  ) u_eng_cmd_mux (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .job_valid_i  (qm_cmd_job_valid),
      .job_ready_o  (cmd_qm_job_ready),
      .job_i        (qm_cmd_job),
      .abort_valid_i(qm_cmd_abort_valid),
      .abort_ready_o(cmd_qm_abort_ready),
      .abort_mask_i (qm_cmd_abort_mask),
      .cmd_valid_o  (cmd_valid_o),
      .cmd_ready_i  (cmd_ready_i),
      .cmd_o        (cmd_o)
  );

  // ---------------------------------------------------------------------------------------------
  // DMA group: read DMA, write DMA, completion writer, AXI port mux
  // ---------------------------------------------------------------------------------------------
  hce_bus_dma #(
      .NUM_CORES         (NUM_CORES),
      .NUM_QUEUES        (NUM_QUEUES),
      .AXI_DATA_W        (AXI_DATA_W),
      .RD_OUTSTANDING    (RD_OUTSTANDING),
      .RD_BUF_BYTES      (RD_BUF_BYTES),
      .WR_OUTSTANDING    (WR_OUTSTANDING),
      .PREFETCH_PER_QUEUE(PREFETCH_PER_QUEUE),
      .DISPATCH_WINDOW   (DISPATCH_WINDOW)
  ) u_dma (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .port_rst_ni(port_rst_ni),
      .port_req_i(port_req_i),
      .port_ack_o(port_ack_o),
      .m_axi_awid_o(m_axi_awid_o),
      .m_axi_awaddr_o(m_axi_awaddr_o),
      .m_axi_awlen_o(m_axi_awlen_o),
      .m_axi_awsize_o(m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awlock_o(m_axi_awlock_o),
      .m_axi_awcache_o(m_axi_awcache_o),
      .m_axi_awprot_o(m_axi_awprot_o),
      .m_axi_awqos_o(m_axi_awqos_o),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_wdata_o(m_axi_wdata_o),
      .m_axi_wstrb_o(m_axi_wstrb_o),
      .m_axi_wlast_o(m_axi_wlast_o),
      .m_axi_wvalid_o(m_axi_wvalid_o),
      .m_axi_wready_i(m_axi_wready_i),
      .m_axi_bid_i(m_axi_bid_i),
      .m_axi_bresp_i(m_axi_bresp_i),
      .m_axi_bvalid_i(m_axi_bvalid_i),
      .m_axi_bready_o(m_axi_bready_o),
      .m_axi_arid_o(m_axi_arid_o),
      .m_axi_araddr_o(m_axi_araddr_o),
      .m_axi_arlen_o(m_axi_arlen_o),
      .m_axi_arsize_o(m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_arlock_o(m_axi_arlock_o),
      .m_axi_arcache_o(m_axi_arcache_o),
      .m_axi_arprot_o(m_axi_arprot_o),
      .m_axi_arqos_o(m_axi_arqos_o),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_rid_i(m_axi_rid_i),
      .m_axi_rdata_i(m_axi_rdata_i),
      .m_axi_rresp_i(m_axi_rresp_i),
      .m_axi_rlast_i(m_axi_rlast_i),
      .m_axi_rvalid_i(m_axi_rvalid_i),
      .m_axi_rready_o(m_axi_rready_o),
      .rd_cmd_valid_i(rte_dma_rd_cmd_valid),
      .rd_cmd_ready_o(dma_rte_rd_cmd_ready),
      .rd_cmd_i(rd_cmd_i),
      .rd_valid_o(dma_rte_rd_valid),
      .rd_ready_i(rte_dma_rd_ready),
      .rd_meta_o(dma_rte_rd_meta),
      .rd_data_o(dma_rte_rd_data),
      .out_valid_i(rte_dma_out_valid),
      .out_ready_o(dma_rte_out_ready),
      .out_i(out_i),
      .rew_done_tgl_o(rew_done_tgl_o),
      .spill_ret_gray_o(spill_ret_gray_o),
      .desc_ar_valid_i(qm_mux_desc_ar_valid),
      .desc_ar_ready_o(mux_qm_desc_ar_ready),
      .desc_ar_i(qm_mux_desc_ar),
      .desc_r_valid_o(mux_qm_desc_r_valid),
      .desc_r_ready_i(qm_mux_desc_r_ready),
      .desc_r_o(mux_qm_desc_r),
      .desc_r_data_o(mux_qm_desc_r_data),
      .jt_wr_valid_i(rte_dma_jt_wr_valid),
      .jt_wr_job_id_i(qm_wdma_jt_wr_job_id),
      .jt_wr_entry_i(qm_wdma_jt_wr_entry),
      .dcpl_valid_i(qm_cplw_dcpl_valid),
      .dcpl_ready_o(cplw_qm_dcpl_ready),
      .dcpl_i(qm_cplw_dcpl),
      .cw_job_free_valid_o(cplw_qm_job_free_valid),
      .cw_job_free_id_o(cplw_qm_job_free_id),
      .cw_cpl_done_valid_o(cplw_qm_cpl_done_valid),
      .cw_cpl_done_queue_o(cplw_qm_cpl_done_queue),
      .cw_err_valid_o(cplw_qm_err_valid),
      .cw_err_queue_o(cplw_qm_err_queue),
      .cw_halt_valid_o(cplw_qm_halt_valid),
      .cw_halt_queue_o(cplw_qm_halt_queue),
      .qcfg_i(csr_qcfg),
      .q_restart_i(csr_qm_restart),
      .cq_tail_o(cplw_cq_tail),
      .cq_irq_o(cplw_csr_cq_irq),
      .err_rec_valid_o(cplw_csr_err_rec_valid),
      .err_rec_ready_i(csr_cplw_err_rec_ready),
      .err_rec_o(cplw_csr_err_rec),
      .rdbuf_evt_o(rdma_csr_evt),
      .rdbuf_inj_i(csr_inj[RamRdBuf]),
      .rdbuf_inj_fired_o(rdma_csr_inj_fired),
      .scrub_i(csr_scrub),
      .rdbuf_scrub_valid_o(rdma_csr_scrub_valid),
      .rdbuf_scrub_addr_o(rdma_csr_scrub_addr)
  );

  // ---------------------------------------------------------------------------------------------
  // Key-load arbiter: sideband port and CSR staging register into the key-load FIFO
  // ---------------------------------------------------------------------------------------------
  hce_key_load_arb #(
      .NUM_KEYS     (NUM_KEYS),
      .MASKED_KECCAK(MASKED_KECCAK)
  ) u_key_load_arb (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .sb_valid_i  (key_sb_valid_i),
      .sb_ready_o  (key_sb_ready_o),
      .sb_i        (key_sb_i),
      .sb_key1_i   (key_sb_key1_i),
      .csr_valid_i (csr_key_load_valid),
      .csr_ready_o (arb_csr_key_ready),
      .csr_i       (csr_key_load),
      .csr_lock_i  (csr_arb_key_lock),
      .refused_o   (arb_csr_key_refused),
      .fifo_valid_o(key_load_valid_o),
      .fifo_ready_i(key_load_ready_i),
      .fifo_o      (key_load_o),
      .fifo_key1_o (key_load_key1_o)
  );


  // ---------------------------------------------------------------------------------------------
  // AXI4-Stream inline path
  // ---------------------------------------------------------------------------------------------
  // Jobs of the inline unit enter the queue manager's arbiter; hce_inline_route routes their
  // read commands to the hash reader, their read data through the mux in front of the
  // read-data crossing and their output words to the digest writer. The unit is reset by the
  // port reset (aresetn only), so its stream ports and packet buffer are kept across an
  // engine-only reset; the route, whose state follows the jobs, is reset with them.
  // hce_inline_erst is the boundary between the two: it masks every handshake and CSR input
  // while the aclk-domain reset runs and gives the unit the engine reset request and abort.
  if (INLINE_EN) begin : gen_inline
    hce_inl_err_t                                              inl_err;
    logic                                                      inl_err_valid;
    logic                                                      inl_rte_job_valid;
    logic                                                      rte_inl_job_ready;
    hce_inl_job_t                                              inl_rte_job;
    logic                                                      rte_inl_cmd_valid;
    logic                                                      inl_rte_cmd_ready;
    hce_inl_rd_cmd_t                                           rte_inl_cmd;
    logic            [         NumStreams-1:0]                 inl_rte_rd_valid;
    logic            [         NumStreams-1:0]                 rte_inl_rd_ready;
    hce_rd_meta_t    [         NumStreams-1:0]                 inl_rte_rd_meta;
    logic            [         NumStreams-1:0][AXI_DATA_W-1:0] inl_rte_rd_data;
    logic                                                      rte_inl_dg_valid;
    logic            [$clog2(INLINE_PKTS)-1:0]                 rte_inl_dg_pkt;
    logic                                                      eng_busy;
    logic                                                      eng_cut;
    logic                                                      eng_abort;
    hce_inl_prof_t   [       INL_PROFILES-1:0]                 erst_inl_prof;
    logic                                                      erst_inl_enable;
    logic                                                      erst_inl_flush;
    logic            [         NUM_QUEUES-1:0]                 erst_inl_halted;
    hce_scrub_ctrl_t                                           erst_inl_scrub;
    hce_ecc_inj_t                                              erst_inl_inj;
    logic                                                      inl_erst_job_valid;
    logic                                                      erst_inl_job_ready;
    logic                                                      erst_inl_cmd_valid;
    logic                                                      inl_erst_cmd_ready;
    logic            [         NumStreams-1:0]                 inl_erst_rd_valid;
    logic            [         NumStreams-1:0]                 erst_inl_rd_ready;
    logic                                                      erst_inl_dg_valid;

    hce_inline_erst #(
        .NUM_STREAMS(NumStreams),
        .NUM_QUEUES (NUM_QUEUES)
    ) u_inline_erst (
        .clk_i        (clk_i),
        .rst_ni       (port_rst_ni),
        .eng_rst_ni   (rst_ni),
        .req_i        (port_req_i),
        .ack_i        (port_ack_o),
        .busy_o       (eng_busy),
        .cut_o        (eng_cut),
        .abort_o      (eng_abort),
        .prof_i       (csr_inl_prof),
        .prof_o       (erst_inl_prof),
        .enable_i     (csr_inl_enable),
        .enable_o     (erst_inl_enable),
        .flush_i      (csr_inl_flush),
        .flush_o      (erst_inl_flush),
        .q_halted_i   (qm_csr_halted),
        .q_halted_o   (erst_inl_halted),
        .scrub_i      (csr_scrub),
        .scrub_o      (erst_inl_scrub),
        .inj_i        (csr_inj[RamPktBuf]),
        .inj_o        (erst_inl_inj),
        .u_job_valid_i(inl_erst_job_valid),
        .u_job_ready_o(erst_inl_job_ready),
        .e_job_valid_o(inl_rte_job_valid),
        .e_job_ready_i(rte_inl_job_ready),
        .e_cmd_valid_i(rte_inl_cmd_valid),
        .e_cmd_ready_o(inl_rte_cmd_ready),
        .u_cmd_valid_o(erst_inl_cmd_valid),
        .u_cmd_ready_i(inl_erst_cmd_ready),
        .u_out_valid_i(inl_erst_rd_valid),
        .u_out_ready_o(erst_inl_rd_ready),
        .e_out_valid_o(inl_rte_rd_valid),
        .e_out_ready_i(rte_inl_rd_ready),
        .e_dg_valid_i (rte_inl_dg_valid),
        .u_dg_valid_o (erst_inl_dg_valid)
    );

    hce_inline_route #(
        .AXI_DATA_W     (AXI_DATA_W),
        .NUM_CORES      (NUM_CORES),
        .DISPATCH_WINDOW(DISPATCH_WINDOW),
        .INLINE_PKTS    (INLINE_PKTS)
    ) u_inline_route (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .job_valid_i    (inl_rte_job_valid),
        .job_ready_o    (rte_inl_job_ready),
        .job_i          (inl_rte_job),
        .qm_valid_o     (rte_qm_inl_valid),
        .qm_ready_i     (qm_rte_inl_ready),
        .qm_weight_o    (rte_qm_inl_weight),
        .qm_queue_o     (rte_qm_inl_queue),
        .qm_pkt_o       (rte_qm_inl_pkt),
        .qm_out_len_o   (rte_qm_inl_out_len),
        .qm_desc_o      (rte_qm_inl_desc),
        .jt_wr_valid_i  (qm_wdma_jt_wr_valid),
        .jt_wr_job_id_i (qm_wdma_jt_wr_job_id),
        .jt_wr_inl_i    (qm_rte_jt_wr_inl),
        .jt_wr_pkt_i    (qm_rte_jt_wr_pkt),
        .jt_wr_valid_o  (rte_dma_jt_wr_valid),
        .cmd_valid_i    (rd_cmd_valid_i),
        .cmd_ready_o    (rd_cmd_ready_o),
        .cmd_i          (rd_cmd_i),
        .dcmd_valid_o   (rte_dma_rd_cmd_valid),
        .dcmd_ready_i   (dma_rte_rd_cmd_ready),
        .icmd_valid_o   (rte_inl_cmd_valid),
        .icmd_ready_i   (inl_rte_cmd_ready),
        .icmd_o         (rte_inl_cmd),
        .d_valid_i      (dma_rte_rd_valid),
        .d_ready_o      (rte_dma_rd_ready),
        .d_meta_i       (dma_rte_rd_meta),
        .d_data_i       (dma_rte_rd_data),
        .i_valid_i      (inl_rte_rd_valid),
        .i_ready_o      (rte_inl_rd_ready),
        .i_meta_i       (inl_rte_rd_meta),
        .i_data_i       (inl_rte_rd_data),
        .rd_valid_o     (rd_valid_o),
        .rd_ready_i     (rd_ready_i),
        .rd_meta_o      (rd_meta_o),
        .rd_data_o      (rd_data_o),
        .out_valid_i    (out_valid_i),
        .out_ready_o    (out_ready_o),
        .out_i          (out_i),
        .w_valid_o      (rte_dma_out_valid),
        .w_ready_i      (dma_rte_out_ready),
        .dg_valid_o     (rte_inl_dg_valid),
        .dg_pkt_o       (rte_inl_dg_pkt),
        .cw_free_valid_i(cplw_qm_job_free_valid),
        .cw_free_id_i   (cplw_qm_job_free_id),
        .free_valid_o   (rte_qm_job_free_valid),
        .free_id_o      (rte_qm_job_free_id)
    );

    hce_inline #(
        .AXI_DATA_W      (AXI_DATA_W),
        .INLINE_BUF_BYTES(INLINE_BUF_BYTES),
        .INLINE_PKTS     (INLINE_PKTS),
        .NUM_CORES       (NUM_CORES),
        .NUM_QUEUES      (NUM_QUEUES),
        .OPEN_JOBS       (1'b0),
        .RECORD_HASH     (1'b0)
    ) u_inline (
        .clk_i          (clk_i),
        .rst_ni         (port_rst_ni),
        .s_axis_tvalid_i(s_axis_tvalid_i),
        .s_axis_tready_o(s_axis_tready_o),
        .s_axis_tdata_i (s_axis_tdata_i),
        .s_axis_tkeep_i (s_axis_tkeep_i),
        .s_axis_tlast_i (s_axis_tlast_i),
        .s_axis_tid_i   (s_axis_tid_i),
        .m_axis_tvalid_o(m_axis_tvalid_o),
        .m_axis_tready_i(m_axis_tready_i),
        .m_axis_tdata_o (m_axis_tdata_o),
        .m_axis_tkeep_o (m_axis_tkeep_o),
        .m_axis_tlast_o (m_axis_tlast_o),
        .m_axis_tid_o   (m_axis_tid_o),
        .m_axis_tuser_o (m_axis_tuser_o),
        .prof_i         (erst_inl_prof),
        .enable_i       (erst_inl_enable),
        .flush_i        (erst_inl_flush),
        .flush_busy_o   (inl_csr_flush_busy),
        .eng_abort_i    (eng_abort),
        .eng_busy_i     (eng_busy),
        .eng_cut_i      (eng_cut),
        .q_halted_i     (erst_inl_halted),
        .pkt_cnt_o      (inl_csr_pkt_cnt),
        .free_bytes_o   (inl_csr_free_bytes),
        .cnt_pkt_o      (inl_csr_cnt_pkt),
        .cnt_tid_err_o  (inl_csr_cnt_tid_err),
        .cnt_tl_o       (inl_csr_cnt_tl),
        .cnt_poison_o   (inl_csr_cnt_poison),
        .job_valid_o    (inl_erst_job_valid),
        .job_ready_i    (erst_inl_job_ready),
        .job_o          (inl_rte_job),
        .cmd_valid_i    (erst_inl_cmd_valid),
        .cmd_ready_o    (inl_erst_cmd_ready),
        .cmd_i          (rte_inl_cmd),
        .out_valid_o    (inl_erst_rd_valid),
        .out_ready_i    (erst_inl_rd_ready),
        .out_meta_o     (inl_rte_rd_meta),
        .out_data_o     (inl_rte_rd_data),
        .dg_valid_i     (erst_inl_dg_valid),
        .dg_pkt_i       (rte_inl_dg_pkt),
        .dg_word_i      (out_i),
        .err_valid_o    (inl_err_valid),
        .err_o          (inl_err),
        .scrub_i        (erst_inl_scrub),
        .inj_i          (erst_inl_inj),
        .inj_fired_o    (inl_csr_inj_fired),
        .ecc_evt_o      (inl_csr_evt),
        .scrub_uncorr_o (inl_csr_scrub_valid),
        .scrub_addr_o   (inl_csr_scrub_addr)
    );

    // Error-log record of a packet: no descriptor (SQ index ERRLOG_NO_JOB_SQ_IDX), the packet
    // index in the tag, the TID in the address field.
    always_comb begin
      inl_csr_rec        = '0;
      inl_csr_rec.status = inl_err.status;
      inl_csr_rec.queue  = inl_err.queue;
      inl_csr_rec.sq_idx = ERRLOG_NO_JOB_SQ_IDX;
      inl_csr_rec.tag    = TAG_W'(inl_err.index);
      inl_csr_rec.ram    = RAM_PKT_BUF;
      inl_csr_rec.addr   = 16'(inl_err.tid);
    end
    assign inl_csr_rec_valid = inl_err_valid;
    assign inl_csr_rec_stream = (inl_err.status == ST_STREAM_TID) ||
        (inl_err.status == ST_PACKET_TOO_LONG);
  end else begin : gen_no_inline
    assign rte_qm_inl_valid      = 1'b0;
    assign rte_qm_inl_weight     = '0;
    assign rte_qm_inl_queue      = '0;
    assign rte_qm_inl_pkt        = '0;
    assign rte_qm_inl_out_len    = '0;
    assign rte_qm_inl_desc       = '0;
    assign rte_dma_jt_wr_valid   = qm_wdma_jt_wr_valid;
    assign rte_qm_job_free_valid = cplw_qm_job_free_valid;
    assign rte_qm_job_free_id    = cplw_qm_job_free_id;
    assign rte_dma_rd_cmd_valid  = rd_cmd_valid_i;
    assign rd_cmd_ready_o        = dma_rte_rd_cmd_ready;
    assign rd_valid_o            = dma_rte_rd_valid;
    assign rte_dma_rd_ready      = rd_ready_i;
    assign rd_meta_o             = dma_rte_rd_meta;
    assign rd_data_o             = dma_rte_rd_data;
    assign rte_dma_out_valid     = out_valid_i;
    assign out_ready_o           = dma_rte_out_ready;
    assign s_axis_tready_o       = 1'b0;
    assign m_axis_tvalid_o       = 1'b0;
    assign m_axis_tdata_o        = '0;
    assign m_axis_tkeep_o        = '0;
    assign m_axis_tlast_o        = 1'b0;
    assign m_axis_tid_o          = '0;
    assign m_axis_tuser_o        = '0;
    assign inl_csr_flush_busy    = 1'b0;
    assign inl_csr_pkt_cnt       = '0;
    assign inl_csr_free_bytes    = '0;
    assign inl_csr_cnt_pkt       = 1'b0;
    assign inl_csr_cnt_tid_err   = 1'b0;
    assign inl_csr_cnt_tl        = 1'b0;
    assign inl_csr_cnt_poison    = 1'b0;
    assign inl_csr_rec_valid     = 1'b0;
    assign inl_csr_rec           = '0;
    assign inl_csr_rec_stream    = 1'b0;
    assign inl_csr_evt           = '0;
    assign inl_csr_scrub_valid   = 1'b0;
    assign inl_csr_scrub_addr    = '0;
    assign inl_csr_inj_fired     = 1'b0;
    logic unused_inl;
    assign unused_inl = ^{s_axis_tvalid_i, s_axis_tdata_i, s_axis_tkeep_i, s_axis_tlast_i,
                          s_axis_tid_i, m_axis_tready_i, csr_inl_prof, csr_inl_enable,
                          csr_inl_flush, qm_rte_inl_ready, qm_rte_jt_wr_inl, qm_rte_jt_wr_pkt};
  end

endmodule
