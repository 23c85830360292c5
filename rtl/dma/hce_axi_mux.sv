// hce_axi_mux: AXI4 manager port shared by the read DMA, queue manager, write DMA, completion
//              writer and spill paths: the read-channel mux, the write-channel mux and the port
//              guard (hce_axi_rd_mux, hce_axi_wr_mux, hce_axi_guard).
// Function : AR and AW: round robin among the data, descriptor/record and spill clients. The
//            granted AW's client and AxLEN enter a W-order FIFO; W beats come only from the
//            client at its head (or, with it empty, the one granted in this cycle) until WLAST,
//            in AW order. R and B are routed by ID class (ID bits 5:4) through a fall-through
//            hold register each (READY is its "empty" flop); the reserved class is dropped.
//            The mux adds INCR bursts, cache 4'b0011, prot, lock and QoS zero.
//            Port guard (port_rst_ni only): an engine reset request stops all grants, waits
//            until no granted AW owes a W beat and acknowledges (port_ack_o asserts rst_ni).
//            The internal reset sets a drain flag: no grant, every R and B taken and dropped,
//            an offered AR, AW or W kept unchanged; it clears once nothing is outstanding.
// Latency  : 1 cycle on AR, AW and W (port registers); R and B combinational to the clients
//            while the hold register is empty. A burst's first W beat can leave with its AW.
// Handshake: AXI valid/ready on every channel; a client's ready is high only when it is
//            granted (AR/AW) or at the W-order head (W), never while draining; a response goes
//            to the client of its ID class (R/B). No port output depends on a port input in the
//            same cycle.
module hce_axi_mux
  import hce_pkg::*;
#(
    parameter int unsigned AXI_DATA_W = 128,
    parameter int unsigned RD_OUTSTANDING = 16,  // read-DMA bursts (class 0 reads)
    parameter int unsigned WR_OUTSTANDING = 8,  // write-DMA bursts (class 0 writes)
    parameter int unsigned NUM_QUEUES = 8,  // completion records: up to 4 per queue
    parameter int unsigned PREFETCH_PER_QUEUE = 4,  // descriptor reads per queue
    parameter int unsigned NUM_CORES = 4,  // spill reads and writes, one per core
    parameter int unsigned W_ORDER_DEPTH = 8,
    localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8
) (
    input  logic                         clk_i,             // aclk
    input  logic                         rst_ni,            // aclk internal reset, active low
    input  logic                         port_rst_ni,       // port reset (aresetn), active low
    input  logic                         port_req_i,        // engine reset requested (aclk)
    output logic                         port_ack_o,        // stopped: internal reset may assert
    // Read client: read DMA (class IDC_DATA)
    input  logic                         data_ar_valid_i,   // burst request
    output logic                         data_ar_ready_o,   // accepted
    input  hce_axi_ax_t                  data_ar_i,         // request
    output logic                         data_r_valid_o,    // beat
    input  logic                         data_r_ready_i,    // taken
    output hce_axi_r_t                   data_r_o,          // id, resp, last
    output logic        [AXI_DATA_W-1:0] data_r_data_o,     // data
    // Read client: queue manager descriptors (class IDC_DESC)
    input  logic                         desc_ar_valid_i,   // burst request
    output logic                         desc_ar_ready_o,   // accepted
    input  hce_axi_ax_t                  desc_ar_i,         // request
    output logic                         desc_r_valid_o,    // beat
    input  logic                         desc_r_ready_i,    // taken
    output hce_axi_r_t                   desc_r_o,          // id, resp, last
    output logic        [AXI_DATA_W-1:0] desc_r_data_o,     // data
    // Read client: spill reads (class IDC_SPILL)
    input  logic                         spill_ar_valid_i,  // burst request
    output logic                         spill_ar_ready_o,  // accepted
    input  hce_axi_ax_t                  spill_ar_i,        // request
    output logic                         spill_r_valid_o,   // beat
    input  logic                         spill_r_ready_i,   // taken
    output hce_axi_r_t                   spill_r_o,         // id, resp, last
    output logic        [AXI_DATA_W-1:0] spill_r_data_o,    // data
    // Write client: write DMA data (class IDC_DATA)
    input  logic                         data_aw_valid_i,   // burst request
    output logic                         data_aw_ready_o,   // accepted
    input  hce_axi_ax_t                  data_aw_i,         // request
    input  logic                         data_w_valid_i,    // beat
    output logic                         data_w_ready_o,    // taken
    input  logic        [AXI_DATA_W-1:0] data_w_data_i,     // data
    input  logic        [BEAT_BYTES-1:0] data_w_strb_i,     // strobes
    input  logic                         data_w_last_i,     // last beat
    output logic                         data_b_valid_o,    // response
    input  logic                         data_b_ready_i,    // taken
    output hce_axi_b_t                   data_b_o,          // id, resp
    // Write client: completion records (class IDC_DESC)
    input  logic                         cpl_aw_valid_i,    // burst request
    output logic                         cpl_aw_ready_o,    // accepted
    input  hce_axi_ax_t                  cpl_aw_i,          // request
    input  logic                         cpl_w_valid_i,     // beat
    output logic                         cpl_w_ready_o,     // taken
    input  logic        [AXI_DATA_W-1:0] cpl_w_data_i,      // data
    input  logic        [BEAT_BYTES-1:0] cpl_w_strb_i,      // strobes
    input  logic                         cpl_w_last_i,      // last beat
    output logic                         cpl_b_valid_o,     // response
    input  logic                         cpl_b_ready_i,     // taken
    output hce_axi_b_t                   cpl_b_o,           // id, resp
    // Write client: spill writes (class IDC_SPILL)
    input  logic                         spill_aw_valid_i,  // burst request
    output logic                         spill_aw_ready_o,  // accepted
    input  hce_axi_ax_t                  spill_aw_i,        // request
    input  logic                         spill_w_valid_i,   // beat
    output logic                         spill_w_ready_o,   // taken
    input  logic        [AXI_DATA_W-1:0] spill_w_data_i,    // data
    input  logic        [BEAT_BYTES-1:0] spill_w_strb_i,    // strobes
    input  logic                         spill_w_last_i,    // last beat
    output logic                         spill_b_valid_o,   // response
    input  logic                         spill_b_ready_i,   // taken
    output hce_axi_b_t                   spill_b_o,         // id, resp
    // AXI4 manager port: write address
    output logic        [  AXI_ID_W-1:0] m_axi_awid_o,      // ID
    output logic        [    ADDR_W-1:0] m_axi_awaddr_o,    // address
    output logic        [ AXI_LEN_W-1:0] m_axi_awlen_o,     // beats - 1
    output logic        [           2:0] m_axi_awsize_o,    // log2 bytes per beat
    output logic        [           1:0] m_axi_awburst_o,   // INCR
    output logic        [           3:0] m_axi_awcache_o,   // 4'b0011
    output logic        [           2:0] m_axi_awprot_o,    // 3'b000
    output logic                         m_axi_awlock_o,    // 0
    output logic        [           3:0] m_axi_awqos_o,     // 0
    output logic                         m_axi_awvalid_o,   // valid
    input  logic                         m_axi_awready_i,   // ready
    // AXI4 manager port: write data
    output logic        [AXI_DATA_W-1:0] m_axi_wdata_o,     // data
    output logic        [BEAT_BYTES-1:0] m_axi_wstrb_o,     // strobes
    output logic                         m_axi_wlast_o,     // last beat
    output logic                         m_axi_wvalid_o,    // valid
    input  logic                         m_axi_wready_i,    // ready
    // AXI4 manager port: write response
    input  logic        [  AXI_ID_W-1:0] m_axi_bid_i,       // ID
    input  logic        [           1:0] m_axi_bresp_i,     // response
    input  logic                         m_axi_bvalid_i,    // valid
    output logic                         m_axi_bready_o,    // ready
    // AXI4 manager port: read address
    output logic        [  AXI_ID_W-1:0] m_axi_arid_o,      // ID
    output logic        [    ADDR_W-1:0] m_axi_araddr_o,    // address
    output logic        [ AXI_LEN_W-1:0] m_axi_arlen_o,     // beats - 1
    output logic        [           2:0] m_axi_arsize_o,    // log2 bytes per beat
    output logic        [           1:0] m_axi_arburst_o,   // INCR
    output logic        [           3:0] m_axi_arcache_o,   // 4'b0011
    output logic        [           2:0] m_axi_arprot_o,    // 3'b000
    output logic                         m_axi_arlock_o,    // 0
    output logic        [           3:0] m_axi_arqos_o,     // 0
    output logic                         m_axi_arvalid_o,   // valid
    input  logic                         m_axi_arready_i,   // ready
    // AXI4 manager port: read data
    input  logic        [  AXI_ID_W-1:0] m_axi_rid_i,       // ID
    input  logic        [AXI_DATA_W-1:0] m_axi_rdata_i,     // data
    input  logic        [           1:0] m_axi_rresp_i,     // response
    input  logic                         m_axi_rlast_i,     // last beat
    input  logic                         m_axi_rvalid_i,    // valid
    output logic                         m_axi_rready_o     // ready
);

  if (AXI_DATA_W != 64 && AXI_DATA_W != 128) begin : gen_err_data_w
    $error("hce_axi_mux: AXI_DATA_W must be 64 or 128");
  end
  if (W_ORDER_DEPTH < 2) begin : gen_err_order
    $error("hce_axi_mux: W_ORDER_DEPTH must be at least 2");
  end
  // The outstanding-transaction limits are not enforced here (each client enforces its own);
  // they bound the bound port checker and are checked for range.
  if (RD_OUTSTANDING < 2 || RD_OUTSTANDING > MAX_RD_OUTSTANDING) begin : gen_err_rd
    $error("hce_axi_mux: RD_OUTSTANDING must be 2..16");
  end
  if (WR_OUTSTANDING < 2 || WR_OUTSTANDING > MAX_WR_OUTSTANDING) begin : gen_err_wr
    $error("hce_axi_mux: WR_OUTSTANDING must be 2..8");
  end
  if (NUM_QUEUES < 1 || NUM_QUEUES > MAX_QUEUES) begin : gen_err_queues
    $error("hce_axi_mux: NUM_QUEUES must be 1..8");
  end
  if (PREFETCH_PER_QUEUE < 1 || PREFETCH_PER_QUEUE > 16) begin : gen_err_prefetch
    $error("hce_axi_mux: PREFETCH_PER_QUEUE must be 1..16");
  end
  if (NUM_CORES < 1 || NUM_CORES > MAX_CORES) begin : gen_err_cores
    $error("hce_axi_mux: NUM_CORES must be 1..4");
  end

  // Outstanding-count widths: every transaction the clients can have in flight at once.
  localparam int unsigned RdOutMax = RD_OUTSTANDING + NUM_QUEUES * PREFETCH_PER_QUEUE + NUM_CORES;
  // Completion records in flight: CPL_PER_QUEUE per queue, CPL_OUTSTANDING in all.
  localparam int unsigned CplOutMax = hce_dma_pkg::cpl_out_max(NUM_QUEUES);
  localparam int unsigned WrOutMax = WR_OUTSTANDING + CplOutMax + NUM_CORES;

  logic grant_en;  // the guard lets AR and AW be granted
  logic drain;  // drop responses of transactions issued before an internal reset
  logic r_hold;
  logic order_valid;
  logic w_out_valid;
  logic b_hold;
  logic ar_skid;
  logic wr_skid;

  hce_axi_guard #(
      .RD_OUT_MAX(RdOutMax),
      .WR_OUT_MAX(WrOutMax)
  ) u_guard (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .port_rst_ni    (port_rst_ni),
      .port_req_i     (port_req_i),
      .port_ack_o     (port_ack_o),
      .grant_en_o     (grant_en),
      .drain_o        (drain),
      .m_axi_arvalid_i(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_i (m_axi_rready_o),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .m_axi_awvalid_i(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_i (m_axi_bready_o),
      .w_out_valid_i  (w_out_valid),
      .order_valid_i  (order_valid),
      .r_hold_i       (r_hold),
      .b_hold_i       (b_hold),
      .skid_i         (ar_skid || wr_skid)
  );

  hce_axi_rd_mux #(
      .AXI_DATA_W(AXI_DATA_W)
  ) u_rd_mux (
      .clk_i(clk_i),
      .port_rst_ni(port_rst_ni),
      .grant_en_i(grant_en),
      .drain_i(drain),
      .r_hold_o(r_hold),
      .ar_skid_o(ar_skid),
      .data_ar_valid_i(data_ar_valid_i),
      .data_ar_ready_o(data_ar_ready_o),
      .data_ar_i(data_ar_i),
      .data_r_valid_o(data_r_valid_o),
      .data_r_ready_i(data_r_ready_i),
      .data_r_o(data_r_o),
      .data_r_data_o(data_r_data_o),
      .desc_ar_valid_i(desc_ar_valid_i),
      .desc_ar_ready_o(desc_ar_ready_o),
      .desc_ar_i(desc_ar_i),
      .desc_r_valid_o(desc_r_valid_o),
      .desc_r_ready_i(desc_r_ready_i),
      .desc_r_o(desc_r_o),
      .desc_r_data_o(desc_r_data_o),
      .spill_ar_valid_i(spill_ar_valid_i),
      .spill_ar_ready_o(spill_ar_ready_o),
      .spill_ar_i(spill_ar_i),
      .spill_r_valid_o(spill_r_valid_o),
      .spill_r_ready_i(spill_r_ready_i),
      .spill_r_o(spill_r_o),
      .spill_r_data_o(spill_r_data_o),
      .m_axi_arid_o(m_axi_arid_o),
      .m_axi_araddr_o(m_axi_araddr_o),
      .m_axi_arlen_o(m_axi_arlen_o),
      .m_axi_arsize_o(m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_arcache_o(m_axi_arcache_o),
      .m_axi_arprot_o(m_axi_arprot_o),
      .m_axi_arlock_o(m_axi_arlock_o),
      .m_axi_arqos_o(m_axi_arqos_o),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_rid_i(m_axi_rid_i),
      .m_axi_rdata_i(m_axi_rdata_i),
      .m_axi_rresp_i(m_axi_rresp_i),
      .m_axi_rlast_i(m_axi_rlast_i),
      .m_axi_rvalid_i(m_axi_rvalid_i),
      .m_axi_rready_o(m_axi_rready_o)
  );

  hce_axi_wr_mux #(
      .AXI_DATA_W   (AXI_DATA_W),
      .W_ORDER_DEPTH(W_ORDER_DEPTH)
  ) u_wr_mux (
      .clk_i(clk_i),
      .port_rst_ni(port_rst_ni),
      .grant_en_i(grant_en),
      .drain_i(drain),
      .order_valid_o(order_valid),
      .w_out_valid_o(w_out_valid),
      .b_hold_o(b_hold),
      .wr_skid_o(wr_skid),
      .data_aw_valid_i(data_aw_valid_i),
      .data_aw_ready_o(data_aw_ready_o),
      .data_aw_i(data_aw_i),
      .data_w_valid_i(data_w_valid_i),
      .data_w_ready_o(data_w_ready_o),
      .data_w_data_i(data_w_data_i),
      .data_w_strb_i(data_w_strb_i),
      .data_w_last_i(data_w_last_i),
      .data_b_valid_o(data_b_valid_o),
      .data_b_ready_i(data_b_ready_i),
      .data_b_o(data_b_o),
      .cpl_aw_valid_i(cpl_aw_valid_i),
      .cpl_aw_ready_o(cpl_aw_ready_o),
      .cpl_aw_i(cpl_aw_i),
      .cpl_w_valid_i(cpl_w_valid_i),
      .cpl_w_ready_o(cpl_w_ready_o),
      .cpl_w_data_i(cpl_w_data_i),
      .cpl_w_strb_i(cpl_w_strb_i),
      .cpl_w_last_i(cpl_w_last_i),
      .cpl_b_valid_o(cpl_b_valid_o),
      .cpl_b_ready_i(cpl_b_ready_i),
      .cpl_b_o(cpl_b_o),
      .spill_aw_valid_i(spill_aw_valid_i),
      .spill_aw_ready_o(spill_aw_ready_o),
      .spill_aw_i(spill_aw_i),
      .spill_w_valid_i(spill_w_valid_i),
      .spill_w_ready_o(spill_w_ready_o),
      .spill_w_data_i(spill_w_data_i),
      .spill_w_strb_i(spill_w_strb_i),
      .spill_w_last_i(spill_w_last_i),
      .spill_b_valid_o(spill_b_valid_o),
      .spill_b_ready_i(spill_b_ready_i),
      .spill_b_o(spill_b_o),
      .m_axi_awid_o(m_axi_awid_o),
      .m_axi_awaddr_o(m_axi_awaddr_o),
      .m_axi_awlen_o(m_axi_awlen_o),
      .m_axi_awsize_o(m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awcache_o(m_axi_awcache_o),
      .m_axi_awprot_o(m_axi_awprot_o),
      .m_axi_awlock_o(m_axi_awlock_o),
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
      .m_axi_bready_o(m_axi_bready_o)
  );

endmodule
