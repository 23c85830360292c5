// hce_top: Abacus-HCE, hash and MAC offload engine, top level.
// Function : aclk domain (hce_bus_top): AXI4-Lite CSR block with the RAS unit, queue manager,
//            read DMA, write DMA, completion writer and AXI port mux; eclk domain
//            (hce_eng_top): dispatcher, core clusters, arbiters and engine registers; between
//            them every clock-domain crossing in hce_cdc; hce_reset holds both domains in reset
//            while either reset input is low. Defaults are the Datacenter-RoT configuration.
//            The key sideband port feeds the key-load arbiter in hce_bus_top (its fields map
//            onto hce_key_load_t); the key-load FIFO carries its operations and the CSR key
//            loads to the key store in hce_eng_top. Node-stack spill bursts of the tree
//            sequencers leave through the write DMA and return through the read DMA.
// Latency  : see the units; doorbell to completion record is set by memory latency and job.
// Handshake: AXI4 on m_axi_*, AXI4-Lite on s_axil_*, valid/ready on the key port, AXI4-Stream
//            on s_axis_* and m_axis_* (INLINE_EN); interrupts are levels from the CSR block;
//            inj_en_i is a level (low: injection locked).
module hce_top
  import hce_pkg::*;
  import hce_disp_pkg::*;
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

    parameter int unsigned SHA2_ROUNDS_PER_CYCLE = 1,      // SHA-2 rounds per round cycle, 1 or 2
    // Fault detection by recomputation (next release, incomplete: off in both shipped
    // configurations; doc/units/verify.rst, Implementation status)
    parameter bit          VERIFY                = 0,
    parameter bit          MASKED_KECCAK         = 0,      // masked Keccak option (units/masking)
    // Two TREE jobs per core, one per lane (1 in both shipped configurations; doc/units/
    // cts_tree.rst, Two jobs on one core)
    parameter int unsigned TREE_JOBS             = 1,
    // AXI4-Stream inline path (next release, incomplete: off in both shipped configurations;
    // doc/units/inline.rst, State of the implementation)
    parameter bit          INLINE_EN             = 0,
    parameter int unsigned INLINE_BUF_BYTES      = 32768,  // packet buffer bytes
    parameter int unsigned INLINE_PKTS           = 16,     // packet-table entries
    parameter int unsigned ENT_W                 = 64      // entropy port word, 32 or 64 bits
) (
    // Clocks and resets (active low, asserted asynchronously)
    input  logic                   aclk,
    input  logic                   aresetn,
    input  logic                   eclk,
    input  logic                   eresetn,
    // AXI4 manager: write address
    output logic [   AXI_ID_W-1:0] m_axi_awid,
    output logic [     ADDR_W-1:0] m_axi_awaddr,
    output logic [  AXI_LEN_W-1:0] m_axi_awlen,
    output logic [            2:0] m_axi_awsize,
    output logic [            1:0] m_axi_awburst,
    output logic                   m_axi_awlock,
    output logic [            3:0] m_axi_awcache,
    output logic [            2:0] m_axi_awprot,
    output logic [            3:0] m_axi_awqos,
    output logic                   m_axi_awvalid,
    input  logic                   m_axi_awready,
    // AXI4 manager: write data
    output logic [ AXI_DATA_W-1:0] m_axi_wdata,
    output logic [      StrbW-1:0] m_axi_wstrb,
    output logic                   m_axi_wlast,
    output logic                   m_axi_wvalid,
    input  logic                   m_axi_wready,
    // AXI4 manager: write response
    input  logic [   AXI_ID_W-1:0] m_axi_bid,
    input  logic [            1:0] m_axi_bresp,
    input  logic                   m_axi_bvalid,
    output logic                   m_axi_bready,
    // AXI4 manager: read address
    output logic [   AXI_ID_W-1:0] m_axi_arid,
    output logic [     ADDR_W-1:0] m_axi_araddr,
    output logic [  AXI_LEN_W-1:0] m_axi_arlen,
    output logic [            2:0] m_axi_arsize,
    output logic [            1:0] m_axi_arburst,
    output logic                   m_axi_arlock,
    output logic [            3:0] m_axi_arcache,
    output logic [            2:0] m_axi_arprot,
    output logic [            3:0] m_axi_arqos,
    output logic                   m_axi_arvalid,
    input  logic                   m_axi_arready,
    // AXI4 manager: read data
    input  logic [   AXI_ID_W-1:0] m_axi_rid,
    input  logic [ AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [            1:0] m_axi_rresp,
    input  logic                   m_axi_rlast,
    input  logic                   m_axi_rvalid,
    output logic                   m_axi_rready,
    // AXI4-Lite subordinate: write address, write data, write response
    input  logic [ CSR_ADDR_W-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [           31:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    output logic [            1:0] s_axil_bresp,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    // AXI4-Lite subordinate: read address, read data
    input  logic [ CSR_ADDR_W-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    output logic [           31:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    // Key sideband port from the SoC key manager (aclk)
    input  logic                   key_valid_i,
    output logic                   key_ready_o,
    input  logic [   KEY_ID_W-1:0] key_slot_i,
    input  logic [      KEY_W-1:0] key_data_i,
    input  logic [KEY_BYTES_W-1:0] key_len_i,
    input  logic [            7:0] key_policy_i,
    input  logic                   key_zeroize_i,
    // Interrupts (aclk, active high)
    output logic [ NUM_QUEUES-1:0] irq_cq_o,
    output logic                   irq_err_o,
    // Life-cycle controller (asynchronous level from one of its flops; 1 = injection allowed)
    input  logic                   inj_en_i,
    // Entropy input from the SoC's entropy distribution network (aclk; MASKED_KECCAK builds
    // take words, other builds hold ent_ready_o low)
    input  logic                   ent_valid_i,
    output logic                   ent_ready_o,
    input  logic [      ENT_W-1:0] ent_data_i,
    // Share 1 of the sideband key (with key_valid_i; the key is key_data_i ^ key_data1_i;
    // MASKED_KECCAK builds only, other builds ignore it)
    input  logic [      KEY_W-1:0] key_data1_i,
    // AXI4-Stream subordinate, inline packets in (aclk; s_axis_tready low without INLINE_EN)
    input  logic                   s_axis_tvalid,
    output logic                   s_axis_tready,
    input  logic [ AXI_DATA_W-1:0] s_axis_tdata,
    input  logic [      StrbW-1:0] s_axis_tkeep,
    input  logic                   s_axis_tlast,
    input  logic [  INL_TID_W-1:0] s_axis_tid,
    // AXI4-Stream manager, inline packets out (aclk; m_axis_tvalid low without INLINE_EN)
    output logic                   m_axis_tvalid,
    input  logic                   m_axis_tready,
    output logic [ AXI_DATA_W-1:0] m_axis_tdata,
    output logic [      StrbW-1:0] m_axis_tkeep,
    output logic                   m_axis_tlast,
    output logic [  INL_TID_W-1:0] m_axis_tid,
    output logic [INL_TUSER_W-1:0] m_axis_tuser     // [0] digest beat, [8:1] status, [9] poison
);

  // ---------------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------------
  if (NUM_CORES < 1 || NUM_CORES > MAX_CORES) begin : gen_err_cores
    $error("hce_top: NUM_CORES must be 1..4");
  end
  if (VERIFY && NUM_CORES < 2) begin : gen_err_verify
    $error("hce_top: VERIFY needs at least 2 cores (a copy never runs on its primary's core)");
  end
  if (NUM_QUEUES < 1 || NUM_QUEUES > MAX_QUEUES) begin : gen_err_queues
    $error("hce_top: NUM_QUEUES must be 1..8");
  end
  if (NUM_CONTEXTS < 4 || NUM_CONTEXTS > MAX_CONTEXTS) begin : gen_err_contexts
    $error("hce_top: NUM_CONTEXTS must be 4..64");
  end
  if (NUM_KEYS < 2 || NUM_KEYS > MAX_KEYS) begin : gen_err_keys
    $error("hce_top: NUM_KEYS must be 2..16");
  end
  if (AXI_DATA_W != 64 && AXI_DATA_W != 128) begin : gen_err_data_w
    $error("hce_top: AXI_DATA_W must be 64 or 128");
  end
  if (RD_OUTSTANDING < 2 || RD_OUTSTANDING > MAX_RD_OUTSTANDING ||
      (RD_OUTSTANDING & (RD_OUTSTANDING - 1)) != 0) begin : gen_err_rd_outstanding
    $error("hce_top: RD_OUTSTANDING must be a power of 2 in 2..16");
  end
  if (RD_BUF_BYTES < 512 || RD_BUF_BYTES > 4096) begin : gen_err_rd_buf
    $error("hce_top: RD_BUF_BYTES must be 512..4096");
  end
  if (WR_OUTSTANDING < 2 || WR_OUTSTANDING > MAX_WR_OUTSTANDING) begin : gen_err_wr_outstanding
    $error("hce_top: WR_OUTSTANDING must be 2..8");
  end
  if (PREFETCH_PER_QUEUE != 4) begin : gen_err_prefetch
    $error("hce_top: PREFETCH_PER_QUEUE must be 4");
  end
  if (TREE_STACK_ENTRIES != 64) begin : gen_err_tree_stack
    $error("hce_top: TREE_STACK_ENTRIES must be 64");
  end
  if (TREE_JOBS != 1 && TREE_JOBS != 2) begin : gen_err_tree_jobs
    $error("hce_top: TREE_JOBS must be 1 or 2");
  end
  if (DISPATCH_WINDOW < 4 || DISPATCH_WINDOW > MAX_WINDOW) begin : gen_err_window
    $error("hce_top: DISPATCH_WINDOW must be 4..16");
  end
  if (INLINE_EN && (INLINE_BUF_BYTES < 4096 || INLINE_BUF_BYTES > 65536 ||
                    (INLINE_BUF_BYTES & (INLINE_BUF_BYTES - 1)) != 0)) begin : gen_err_inl_buf
    $error("hce_top: INLINE_BUF_BYTES must be a power of 2 in 4096..65536");
  end
  if (INLINE_EN && (INLINE_PKTS < 4 || INLINE_PKTS > 32 ||
                    (INLINE_PKTS & (INLINE_PKTS - 1)) != 0)) begin : gen_err_inl_pkts
    $error("hce_top: INLINE_PKTS must be a power of 2 in 4..32");
  end
  if (ENT_W != 32 && ENT_W != 64) begin : gen_err_ent_w
    $error("hce_top: ENT_W must be 32 or 64");
  end

  localparam int unsigned NumStreams = 2 * NUM_CORES;

  // ---------------------------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------------------------
  logic arst_n;  // aclk domain
  logic arst_port_n;  // AXI4 manager port registers (aresetn only)
  logic erst_n;
  logic rst_port_req;  // engine reset requested: the port guard stops granting
  logic rst_port_ack;  // port guard stopped: the aclk domain enters reset

  hce_reset u_reset (
      .aclk_i      (aclk),
      .aresetn_i   (aresetn),
      .arst_no     (arst_n),
      .arst_port_no(arst_port_n),
      .port_req_o  (rst_port_req),
      .port_ack_i  (rst_port_ack),
      .eclk_i      (eclk),
      .eresetn_i   (eresetn),
      .erst_no     (erst_n)
  );

  // ---------------------------------------------------------------------------------------------
  // Bus domain
  // ---------------------------------------------------------------------------------------------
  logic                                           cmd_cdc_valid;
  logic                                           cdc_cmd_ready;
  hce_eng_cmd_t                                   cmd_cdc;
  logic                                           cdc_rdma_cmd_valid;
  logic                                           rdma_cdc_cmd_ready;
  hce_rd_cmd_t                                    cdc_rdma_cmd;
  logic          [NumStreams-1:0]                 rdma_cdc_rd_valid;
  logic          [NumStreams-1:0]                 cdc_rdma_rd_ready;
  hce_rd_meta_t  [NumStreams-1:0]                 rdma_cdc_rd_meta;
  logic          [NumStreams-1:0][AXI_DATA_W-1:0] rdma_cdc_rd_data;
  logic                                           cdc_wdma_out_valid;
  logic                                           wdma_cdc_out_ready;
  hce_out_word_t                                  cdc_wdma_out;
  logic          [MAX_WINDOW-1:0]                 wdma_cdc_rew_tgl;  // rewind done, aclk
  logic          [MAX_WINDOW-1:0]                 cdc_eng_rew_tgl;  // the same in eclk
  hce_spill_cr_t [ NUM_CORES-1:0]                 wdma_cdc_spill_ret;  // spill credits, aclk
  hce_spill_cr_t [ NUM_CORES-1:0]                 cdc_eng_spill_ret;  // the same in eclk
  logic                                           csr_cdc_req_valid;
  logic                                           cdc_csr_req_ready;
  hce_csr_req_t                                   csr_cdc_req;
  logic                                           cdc_csr_rsp_valid;
  logic                                           csr_cdc_rsp_ready;
  hce_csr_rsp_t                                   cdc_csr_rsp;
  logic                                           cdc_csr_ras_valid;
  logic                                           csr_cdc_ras_ready;
  hce_ras_evt_t                                   cdc_csr_ras;
  hce_key_load_t                                  key_sb;
  logic                                           bus_cdc_key_valid;
  logic                                           cdc_bus_key_ready;
  hce_key_load_t                                  bus_cdc_key;
  logic          [     KEY_W-1:0]                 bus_cdc_key1;
  logic          [     KEY_W-1:0]                 cdc_eng_key1;
  logic                                           cdc_bus_inj_en;  // inj_en_i, aclk
  logic                                           bus_cdc_inj_lock;  // INJ_LOCK, aclk flop
  logic                                           cdc_eng_inj_allow;  // injection allowed, eclk
  logic                                           cdc_bus_ent_evt;  // ERR_CAUSE_ENTROPY, aclk

  // Sideband port fields onto the key-load payload.
  always_comb begin
    key_sb         = '0;
    key_sb.zeroize = key_zeroize_i;
    key_sb.slot    = key_slot_i;
    key_sb.len     = key_len_i;
    key_sb.policy  = key_policy_i;
    key_sb.key     = key_data_i;
  end

  hce_bus_top #(
      .SHA2_ROUNDS_PER_CYCLE(SHA2_ROUNDS_PER_CYCLE),
      .VERIFY               (VERIFY),
      .MASKED_KECCAK        (MASKED_KECCAK),
      .NUM_CORES            (NUM_CORES),
      .NUM_QUEUES           (NUM_QUEUES),
      .NUM_CONTEXTS         (NUM_CONTEXTS),
      .NUM_KEYS             (NUM_KEYS),
      .AXI_DATA_W           (AXI_DATA_W),
      .RD_OUTSTANDING       (RD_OUTSTANDING),
      .RD_BUF_BYTES         (RD_BUF_BYTES),
      .WR_OUTSTANDING       (WR_OUTSTANDING),
      .PREFETCH_PER_QUEUE   (PREFETCH_PER_QUEUE),
      .TREE_STACK_ENTRIES   (TREE_STACK_ENTRIES),
      .DISPATCH_WINDOW      (DISPATCH_WINDOW),
      .INLINE_EN            (INLINE_EN),
      .INLINE_BUF_BYTES     (INLINE_BUF_BYTES),
      .INLINE_PKTS          (INLINE_PKTS)
  ) u_bus_top (
      .clk_i           (aclk),
      .rst_ni          (arst_n),
      .port_rst_ni     (arst_port_n),
      .port_req_i      (rst_port_req),
      .port_ack_o      (rst_port_ack),
      .m_axi_awid_o    (m_axi_awid),
      .m_axi_awaddr_o  (m_axi_awaddr),
      .m_axi_awlen_o   (m_axi_awlen),
      .m_axi_awsize_o  (m_axi_awsize),
      .m_axi_awburst_o (m_axi_awburst),
      .m_axi_awlock_o  (m_axi_awlock),
      .m_axi_awcache_o (m_axi_awcache),
      .m_axi_awprot_o  (m_axi_awprot),
      .m_axi_awqos_o   (m_axi_awqos),
      .m_axi_awvalid_o (m_axi_awvalid),
      .m_axi_awready_i (m_axi_awready),
      .m_axi_wdata_o   (m_axi_wdata),
      .m_axi_wstrb_o   (m_axi_wstrb),
      .m_axi_wlast_o   (m_axi_wlast),
      .m_axi_wvalid_o  (m_axi_wvalid),
      .m_axi_wready_i  (m_axi_wready),
      .m_axi_bid_i     (m_axi_bid),
      .m_axi_bresp_i   (m_axi_bresp),
      .m_axi_bvalid_i  (m_axi_bvalid),
      .m_axi_bready_o  (m_axi_bready),
      .m_axi_arid_o    (m_axi_arid),
      .m_axi_araddr_o  (m_axi_araddr),
      .m_axi_arlen_o   (m_axi_arlen),
      .m_axi_arsize_o  (m_axi_arsize),
      .m_axi_arburst_o (m_axi_arburst),
      .m_axi_arlock_o  (m_axi_arlock),
      .m_axi_arcache_o (m_axi_arcache),
      .m_axi_arprot_o  (m_axi_arprot),
      .m_axi_arqos_o   (m_axi_arqos),
      .m_axi_arvalid_o (m_axi_arvalid),
      .m_axi_arready_i (m_axi_arready),
      .m_axi_rid_i     (m_axi_rid),
      .m_axi_rdata_i   (m_axi_rdata),
      .m_axi_rresp_i   (m_axi_rresp),
      .m_axi_rlast_i   (m_axi_rlast),
      .m_axi_rvalid_i  (m_axi_rvalid),
      .m_axi_rready_o  (m_axi_rready),
      .s_axil_awaddr_i (s_axil_awaddr),
      .s_axil_awprot_i (s_axil_awprot),
      .s_axil_awvalid_i(s_axil_awvalid),
      .s_axil_awready_o(s_axil_awready),
      .s_axil_wdata_i  (s_axil_wdata),
      .s_axil_wstrb_i  (s_axil_wstrb),
      .s_axil_wvalid_i (s_axil_wvalid),
      .s_axil_wready_o (s_axil_wready),
      .s_axil_bresp_o  (s_axil_bresp),
      .s_axil_bvalid_o (s_axil_bvalid),
      .s_axil_bready_i (s_axil_bready),
      .s_axil_araddr_i (s_axil_araddr),
      .s_axil_arprot_i (s_axil_arprot),
      .s_axil_arvalid_i(s_axil_arvalid),
      .s_axil_arready_o(s_axil_arready),
      .s_axil_rdata_o  (s_axil_rdata),
      .s_axil_rresp_o  (s_axil_rresp),
      .s_axil_rvalid_o (s_axil_rvalid),
      .s_axil_rready_i (s_axil_rready),
      .cmd_valid_o     (cmd_cdc_valid),
      .cmd_ready_i     (cdc_cmd_ready),
      .cmd_o           (cmd_cdc),
      .rd_cmd_valid_i  (cdc_rdma_cmd_valid),
      .rd_cmd_ready_o  (rdma_cdc_cmd_ready),
      .rd_cmd_i        (cdc_rdma_cmd),
      .rd_valid_o      (rdma_cdc_rd_valid),
      .rd_ready_i      (cdc_rdma_rd_ready),
      .rd_meta_o       (rdma_cdc_rd_meta),
      .rd_data_o       (rdma_cdc_rd_data),
      .out_valid_i     (cdc_wdma_out_valid),
      .out_ready_o     (wdma_cdc_out_ready),
      .out_i           (cdc_wdma_out),
      .rew_done_tgl_o  (wdma_cdc_rew_tgl),
      .spill_ret_gray_o(wdma_cdc_spill_ret),
      .csr_req_valid_o (csr_cdc_req_valid),
      .csr_req_ready_i (cdc_csr_req_ready),
      .csr_req_o       (csr_cdc_req),
      .csr_rsp_valid_i (cdc_csr_rsp_valid),
      .csr_rsp_ready_o (csr_cdc_rsp_ready),
      .csr_rsp_i       (cdc_csr_rsp),
      .key_sb_valid_i  (key_valid_i),
      .key_sb_ready_o  (key_ready_o),
      .key_sb_i        (key_sb),
      .key_sb_key1_i   (key_data1_i),
      .key_load_valid_o(bus_cdc_key_valid),
      .key_load_ready_i(cdc_bus_key_ready),
      .key_load_o      (bus_cdc_key),
      .key_load_key1_o (bus_cdc_key1),
      .ras_valid_i     (cdc_csr_ras_valid),
      .ras_ready_o     (csr_cdc_ras_ready),
      .ras_i           (cdc_csr_ras),
      .irq_cq_o        (irq_cq_o),
      .irq_err_o       (irq_err_o),
      .inj_en_i        (cdc_bus_inj_en),
      .inj_lock_o      (bus_cdc_inj_lock),
      .ent_evt_i       (cdc_bus_ent_evt),
      .s_axis_tvalid_i (s_axis_tvalid),
      .s_axis_tready_o (s_axis_tready),
      .s_axis_tdata_i  (s_axis_tdata),
      .s_axis_tkeep_i  (s_axis_tkeep),
      .s_axis_tlast_i  (s_axis_tlast),
      .s_axis_tid_i    (s_axis_tid),
      .m_axis_tvalid_o (m_axis_tvalid),
      .m_axis_tready_i (m_axis_tready),
      .m_axis_tdata_o  (m_axis_tdata),
      .m_axis_tkeep_o  (m_axis_tkeep),
      .m_axis_tlast_o  (m_axis_tlast),
      .m_axis_tid_o    (m_axis_tid),
      .m_axis_tuser_o  (m_axis_tuser)
  );

  // ---------------------------------------------------------------------------------------------
  // Clock-domain crossings
  // ---------------------------------------------------------------------------------------------
  logic                                           cdc_eng_cmd_valid;
  logic                                           eng_cdc_cmd_ready;
  hce_eng_cmd_t                                   cdc_eng_cmd;
  logic                                           eng_cdc_rd_cmd_valid;
  logic                                           cdc_eng_rd_cmd_ready;
  hce_rd_cmd_t                                    eng_cdc_rd_cmd;
  logic          [NumStreams-1:0]                 cdc_eng_rd_valid;
  logic          [NumStreams-1:0]                 eng_cdc_rd_ready;
  hce_rd_meta_t  [NumStreams-1:0]                 cdc_eng_rd_meta;
  logic          [NumStreams-1:0][AXI_DATA_W-1:0] cdc_eng_rd_data;
  logic                                           eng_cdc_out_valid;
  logic                                           cdc_eng_out_ready;
  hce_out_word_t                                  eng_cdc_out;
  logic                                           cdc_eng_csr_req_valid;
  logic                                           eng_cdc_csr_req_ready;
  hce_csr_req_t                                   cdc_eng_csr_req;
  logic                                           eng_cdc_csr_rsp_valid;
  logic                                           cdc_eng_csr_rsp_ready;
  hce_csr_rsp_t                                   eng_cdc_csr_rsp;
  logic                                           eng_cdc_ras_valid;
  logic                                           cdc_eng_ras_ready;
  hce_ras_evt_t                                   eng_cdc_ras;
  logic                                           cdc_eng_key_valid;
  logic                                           eng_cdc_key_ready;
  hce_key_load_t                                  cdc_eng_key;

  logic                                           cdc_eng_ent_valid;
  logic                                           eng_cdc_ent_ready;
  logic          [          63:0]                 cdc_eng_ent_data;
  logic                                           eng_cdc_ent_evt;

  hce_cdc #(
      .NUM_CORES    (NUM_CORES),
      .AXI_DATA_W   (AXI_DATA_W),
      .MASKED_KECCAK(MASKED_KECCAK),
      .ENT_W        (ENT_W)
  ) u_cdc (
      .aclk_i           (aclk),
      .arst_ni          (arst_n),
      .eclk_i           (eclk),
      .erst_ni          (erst_n),
      .a_cmd_valid_i    (cmd_cdc_valid),
      .a_cmd_ready_o    (cdc_cmd_ready),
      .a_cmd_i          (cmd_cdc),
      .e_cmd_valid_o    (cdc_eng_cmd_valid),
      .e_cmd_ready_i    (eng_cdc_cmd_ready),
      .e_cmd_o          (cdc_eng_cmd),
      .e_rd_cmd_valid_i (eng_cdc_rd_cmd_valid),
      .e_rd_cmd_ready_o (cdc_eng_rd_cmd_ready),
      .e_rd_cmd_i       (eng_cdc_rd_cmd),
      .a_rd_cmd_valid_o (cdc_rdma_cmd_valid),
      .a_rd_cmd_ready_i (rdma_cdc_cmd_ready),
      .a_rd_cmd_o       (cdc_rdma_cmd),
      .a_rd_valid_i     (rdma_cdc_rd_valid),
      .a_rd_ready_o     (cdc_rdma_rd_ready),
      .a_rd_meta_i      (rdma_cdc_rd_meta),
      .a_rd_data_i      (rdma_cdc_rd_data),
      .e_rd_valid_o     (cdc_eng_rd_valid),
      .e_rd_ready_i     (eng_cdc_rd_ready),
      .e_rd_meta_o      (cdc_eng_rd_meta),
      .e_rd_data_o      (cdc_eng_rd_data),
      .e_out_valid_i    (eng_cdc_out_valid),
      .e_out_ready_o    (cdc_eng_out_ready),
      .e_out_i          (eng_cdc_out),
      .a_out_valid_o    (cdc_wdma_out_valid),
      .a_out_ready_i    (wdma_cdc_out_ready),
      .a_out_o          (cdc_wdma_out),
      .a_rew_tgl_i      (wdma_cdc_rew_tgl),
      .e_rew_tgl_o      (cdc_eng_rew_tgl),
      .a_spill_ret_i    (wdma_cdc_spill_ret),
      .e_spill_ret_o    (cdc_eng_spill_ret),
      .inj_en_i         (inj_en_i),
      .a_inj_en_o       (cdc_bus_inj_en),
      .a_inj_lock_i     (bus_cdc_inj_lock),
      .e_inj_allow_o    (cdc_eng_inj_allow),
      .a_csr_req_valid_i(csr_cdc_req_valid),
      .a_csr_req_ready_o(cdc_csr_req_ready),
      .a_csr_req_i      (csr_cdc_req),
      .e_csr_req_valid_o(cdc_eng_csr_req_valid),
      .e_csr_req_ready_i(eng_cdc_csr_req_ready),
      .e_csr_req_o      (cdc_eng_csr_req),
      .a_key_valid_i    (bus_cdc_key_valid),
      .a_key_ready_o    (cdc_bus_key_ready),
      .a_key_i          (bus_cdc_key),
      .a_key1_i         (bus_cdc_key1),
      .e_key_valid_o    (cdc_eng_key_valid),
      .e_key_ready_i    (eng_cdc_key_ready),
      .e_key_o          (cdc_eng_key),
      .e_key1_o         (cdc_eng_key1),
      .e_csr_rsp_valid_i(eng_cdc_csr_rsp_valid),
      .e_csr_rsp_ready_o(cdc_eng_csr_rsp_ready),
      .e_csr_rsp_i      (eng_cdc_csr_rsp),
      .a_csr_rsp_valid_o(cdc_csr_rsp_valid),
      .a_csr_rsp_ready_i(csr_cdc_rsp_ready),
      .a_csr_rsp_o      (cdc_csr_rsp),
      .e_ras_valid_i    (eng_cdc_ras_valid),
      .e_ras_ready_o    (cdc_eng_ras_ready),
      .e_ras_i          (eng_cdc_ras),
      .a_ras_valid_o    (cdc_csr_ras_valid),
      .a_ras_ready_i    (csr_cdc_ras_ready),
      .a_ras_o          (cdc_csr_ras),
      .a_ent_valid_i    (ent_valid_i),
      .a_ent_ready_o    (ent_ready_o),
      .a_ent_data_i     (ent_data_i),
      .e_ent_valid_o    (cdc_eng_ent_valid),
      .e_ent_ready_i    (eng_cdc_ent_ready),
      .e_ent_data_o     (cdc_eng_ent_data),
      .e_ent_evt_i      (eng_cdc_ent_evt),
      .a_ent_evt_o      (cdc_bus_ent_evt)
  );

  // ---------------------------------------------------------------------------------------------
  // Engine domain
  // ---------------------------------------------------------------------------------------------
  hce_eng_top #(
      .SHA2_ROUNDS_PER_CYCLE(SHA2_ROUNDS_PER_CYCLE),
      .VERIFY               (VERIFY),
      .MASKED_KECCAK        (MASKED_KECCAK),
      .TREE_JOBS            (TREE_JOBS),

      .NUM_CORES      (NUM_CORES),
      .NUM_QUEUES     (NUM_QUEUES),
      .AXI_DATA_W     (AXI_DATA_W),
      .DISPATCH_WINDOW(DISPATCH_WINDOW),
      .NUM_CONTEXTS   (NUM_CONTEXTS),
      .NUM_KEYS       (NUM_KEYS)
  ) u_eng_top (
      .clk_i          (eclk),
      .rst_ni         (erst_n),
      .cmd_valid_i    (cdc_eng_cmd_valid),
      .cmd_ready_o    (eng_cdc_cmd_ready),
      .cmd_i          (cdc_eng_cmd),
      .rd_cmd_valid_o (eng_cdc_rd_cmd_valid),
      .rd_cmd_ready_i (cdc_eng_rd_cmd_ready),
      .rd_cmd_o       (eng_cdc_rd_cmd),
      .rd_valid_i     (cdc_eng_rd_valid),
      .rd_ready_o     (eng_cdc_rd_ready),
      .rd_meta_i      (cdc_eng_rd_meta),
      .rd_data_i      (cdc_eng_rd_data),
      .out_valid_o    (eng_cdc_out_valid),
      .out_ready_i    (cdc_eng_out_ready),
      .out_o          (eng_cdc_out),
      .rew_done_tgl_i (cdc_eng_rew_tgl),
      .spill_ret_i    (cdc_eng_spill_ret),
      .csr_req_valid_i(cdc_eng_csr_req_valid),
      .csr_req_ready_o(eng_cdc_csr_req_ready),
      .csr_req_i      (cdc_eng_csr_req),
      .csr_rsp_valid_o(eng_cdc_csr_rsp_valid),
      .csr_rsp_ready_i(cdc_eng_csr_rsp_ready),
      .csr_rsp_o      (eng_cdc_csr_rsp),
      .key_valid_i    (cdc_eng_key_valid),
      .key_ready_o    (eng_cdc_key_ready),
      .key_i          (cdc_eng_key),
      .key1_i         (cdc_eng_key1),
      .ras_valid_o    (eng_cdc_ras_valid),
      .ras_ready_i    (cdc_eng_ras_ready),
      .ras_o          (eng_cdc_ras),
      .inj_allow_i    (cdc_eng_inj_allow),
      .ent_valid_i    (cdc_eng_ent_valid),
      .ent_ready_o    (eng_cdc_ent_ready),
      .ent_data_i     (cdc_eng_ent_data),
      .ent_evt_o      (eng_cdc_ent_evt)
  );

endmodule
