// hce_axi_mux: AXI4 manager port shared by the read DMA, queue manager, write DMA, completion
//              writer and spill paths, with the port guard for an internal reset.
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

  localparam int unsigned NUM_CLIENTS = 3;  // index 0 data, 1 descriptor/record, 2 spill
  localparam int unsigned CLIENT_W = 2;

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
  localparam int unsigned CplOutMax = (NUM_QUEUES * hce_dma_pkg::CPL_PER_QUEUE <
                                       hce_dma_pkg::CPL_OUTSTANDING) ?
      NUM_QUEUES * hce_dma_pkg::CPL_PER_QUEUE : hce_dma_pkg::CPL_OUTSTANDING;
  localparam int unsigned WrOutMax = WR_OUTSTANDING + CplOutMax + NUM_CORES;
  localparam int unsigned RdOutW = $clog2(RdOutMax + 1);
  localparam int unsigned WrOutW = $clog2(WrOutMax + 1);

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [BEAT_BYTES-1:0] strb;
    logic                  last;
  } w_beat_t;

  typedef struct packed {
    logic [CLIENT_W-1:0]  client;
    logic [AXI_LEN_W-1:0] len;
  } w_order_t;

  // ---------------------------------------------------------------------------------------------
  // Port guard. An engine reset request (port_req_i, synchronized eresetn) sets stop_q: no AR or
  // AW is granted from the next cycle, while everything granted finishes with its clients still
  // running (the W beats of every granted AW are buffered in its client). Once no granted AW owes
  // a W beat (W-order FIFO empty), ack_q is set; it is the internal reset request, so rst_ni
  // asserts right after an aclk edge, driven by a flop, and the port registers never sample a
  // signal that the reset changes. ack_q holds until the request is gone. Both flops are on the
  // port reset and come out of it set, so the internal reset is held until the request has been
  // seen released. The internal reset sets drain_q: no grant, every R and B taken and dropped,
  // offered AR, AW and W kept until their handshakes; it clears once no read or write issued
  // before the reset is outstanding.
  // ---------------------------------------------------------------------------------------------
  logic stop_q;
  logic ack_q;
  logic w_idle;
  logic grant_en;
  logic order_valid;

  always_ff @(posedge clk_i or negedge port_rst_ni) begin
    if (!port_rst_ni) begin
      stop_q <= 1'b1;
      ack_q  <= 1'b1;
    end else begin
      stop_q <= port_req_i || (stop_q && !(ack_q && !port_req_i));
      ack_q  <= stop_q && (ack_q ? port_req_i : w_idle);
    end
  end

  logic              drain_q;
  logic              drain_done;
  logic [RdOutW-1:0] rd_out_q;
  logic [WrOutW-1:0] wr_out_q;
  logic              ar_hs;
  logic              r_last_hs;
  logic              aw_hs;
  logic              b_hs;
  logic              r_hold_q;
  logic              b_hold_q;
  logic              w_out_valid_q;

  assign ar_hs     = m_axi_arvalid_o && m_axi_arready_i;
  assign r_last_hs = m_axi_rvalid_i && m_axi_rready_o && m_axi_rlast_i;
  assign aw_hs     = m_axi_awvalid_o && m_axi_awready_i;
  assign b_hs      = m_axi_bvalid_i && m_axi_bready_o;

  always_ff @(posedge clk_i or negedge port_rst_ni) begin
    if (!port_rst_ni) begin
      rd_out_q <= '0;
    end else if (ar_hs != r_last_hs) begin
      rd_out_q <= ar_hs ? rd_out_q + RdOutW'(1) : rd_out_q - RdOutW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge port_rst_ni) begin
    if (!port_rst_ni) begin
      wr_out_q <= '0;
    end else if (aw_hs != b_hs) begin
      wr_out_q <= aw_hs ? wr_out_q + WrOutW'(1) : wr_out_q - WrOutW'(1);
    end
  end

  assign drain_done = (rd_out_q == '0) && (wr_out_q == '0) && !m_axi_arvalid_o &&
      !m_axi_awvalid_o && !order_valid && !w_out_valid_q && !r_hold_q && !b_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q <= 1'b1;
    end else if (drain_q && drain_done) begin
      drain_q <= 1'b0;
    end
  end

  assign port_ack_o = ack_q;
  assign grant_en   = !drain_q && !stop_q;

  // ---------------------------------------------------------------------------------------------
  // AR
  // ---------------------------------------------------------------------------------------------
  logic        [NUM_CLIENTS-1:0] ar_req;
  logic        [NUM_CLIENTS-1:0] ar_gnt;
  logic        [   CLIENT_W-1:0] ar_idx;
  logic                          ar_skid_ready;
  logic                          ar_go;
  hce_axi_ax_t                   ar_sel;
  hce_axi_ax_t                   ar_out;

  assign ar_req = {spill_ar_valid_i, desc_ar_valid_i, data_ar_valid_i};
  assign ar_go  = ar_skid_ready && grant_en && (|ar_req);

  hce_rr_arb #(
      .N(NUM_CLIENTS)
  ) u_ar_arb (
      .clk_i    (clk_i),
      .rst_ni   (port_rst_ni),
      .req_i    (ar_req),
      .accept_i (ar_go),
      .gnt_o    (ar_gnt),
      .gnt_idx_o(ar_idx)
  );

  always_comb begin
    case (ar_idx)
      2'd1:    ar_sel = desc_ar_i;
      2'd2:    ar_sel = spill_ar_i;
      default: ar_sel = data_ar_i;
    endcase
  end

  assign data_ar_ready_o  = ar_skid_ready && grant_en && ar_gnt[0];
  assign desc_ar_ready_o  = ar_skid_ready && grant_en && ar_gnt[1];
  assign spill_ar_ready_o = ar_skid_ready && grant_en && ar_gnt[2];

  // AR port register: an output register and a skid register, as hce_skid_buf, except that a
  // request in the skid register, granted but never offered on the port, is dropped while
  // draining: it belongs to a client that was reset, and its response would come after the
  // reset. The offered request in the output register is kept until ARREADY.
  logic        ar_out_valid_q;
  logic        ar_skid_valid_q;
  hce_axi_ax_t ar_skid_q;
  logic        ar_out_free;
  logic        ar_out_load_skid;
  logic        ar_out_load_in;
  logic        ar_skid_load;

  assign ar_skid_ready    = !ar_skid_valid_q;
  assign ar_out_free      = !ar_out_valid_q || m_axi_arready_i;
  assign ar_out_load_skid = ar_out_free && ar_skid_valid_q && !drain_q;
  assign ar_out_load_in   = ar_out_free && !ar_skid_valid_q && ar_go;
  assign ar_skid_load     = !ar_out_free && ar_go;

  always_ff @(posedge clk_i or negedge port_rst_ni) begin
    if (!port_rst_ni) begin
      ar_out_valid_q  <= 1'b0;
      ar_skid_valid_q <= 1'b0;
    end else begin
      if (ar_out_free) begin
        ar_out_valid_q <= ar_out_load_skid || ar_out_load_in;
      end
      if (drain_q || ar_out_load_skid) begin
        ar_skid_valid_q <= 1'b0;
      end else if (ar_skid_load) begin
        ar_skid_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_out_load_skid) begin
      ar_out <= ar_skid_q;
    end else if (ar_out_load_in) begin
      ar_out <= ar_sel;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_skid_load) begin
      ar_skid_q <= ar_sel;
    end
  end

  assign m_axi_arvalid_o = ar_out_valid_q;
  assign m_axi_arid_o    = ar_out.id;
  assign m_axi_araddr_o  = ar_out.addr;
  assign m_axi_arlen_o   = ar_out.len;
  assign m_axi_arsize_o  = ar_out.size;
  assign m_axi_arburst_o = AXI_BURST_INCR;
  assign m_axi_arcache_o = 4'b0011;
  assign m_axi_arprot_o  = 3'b000;
  assign m_axi_arlock_o  = 1'b0;
  assign m_axi_arqos_o   = 4'b0000;

  // ---------------------------------------------------------------------------------------------
  // R: routed by ID class through a fall-through hold register. RREADY is the flop "hold register
  // empty", so no port input reaches a port output in the same cycle (the AXI rule against
  // combinational paths between a manager's inputs and outputs). With the register empty a beat
  // passes straight to the client of its ID class; a beat that client does not take in its
  // cycle is kept in the register and offered from there, and RREADY is low until it is taken.
  // Every read client reserves room for a burst's beats before it issues the AR (reorder-buffer
  // slot, prefetch slot), so its ready is high and no beat is ever held in the engine; each
  // client registers the beat itself.
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    hce_axi_r_t            r;
    logic [AXI_DATA_W-1:0] data;
  } r_beat_t;

  r_beat_t       r_hold_beat_q;
  r_beat_t       r_port;
  r_beat_t       r_cur;
  logic          r_cur_valid;
  logic          r_cur_ready;
  hce_id_class_e r_class;

  assign r_port.r.id    = m_axi_rid_i;
  assign r_port.r.resp  = m_axi_rresp_i;
  assign r_port.r.last  = m_axi_rlast_i;
  assign r_port.data    = m_axi_rdata_i;

  assign m_axi_rready_o = !r_hold_q;
  assign r_cur_valid    = r_hold_q || m_axi_rvalid_i;
  assign r_cur          = r_hold_q ? r_hold_beat_q : r_port;
  assign r_class        = hce_id_class_e'(r_cur.r.id[AXI_ID_W-1-:2]);

  // While draining, every beat belongs to a read issued before the internal reset: it is taken
  // and dropped, and no client sees it.
  always_comb begin
    data_r_valid_o  = 1'b0;
    desc_r_valid_o  = 1'b0;
    spill_r_valid_o = 1'b0;
    r_cur_ready     = 1'b1;
    if (!drain_q) begin
      case (r_class)
        IDC_DATA: begin
          data_r_valid_o = r_cur_valid;
          r_cur_ready    = data_r_ready_i;
        end
        IDC_DESC: begin
          desc_r_valid_o = r_cur_valid;
          r_cur_ready    = desc_r_ready_i;
        end
        IDC_SPILL: begin
          spill_r_valid_o = r_cur_valid;
          r_cur_ready     = spill_r_ready_i;
        end
        default: r_cur_ready = 1'b1;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge port_rst_ni) begin
    if (!port_rst_ni) begin
      r_hold_q <= 1'b0;
    end else begin
      r_hold_q <= r_cur_valid && !r_cur_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!r_hold_q && m_axi_rvalid_i && !r_cur_ready) begin
      r_hold_beat_q <= r_port;
    end
  end

  assign data_r_o       = r_cur.r;
  assign desc_r_o       = r_cur.r;
  assign spill_r_o      = r_cur.r;
  assign data_r_data_o  = r_cur.data;
  assign desc_r_data_o  = r_cur.data;
  assign spill_r_data_o = r_cur.data;

  // ---------------------------------------------------------------------------------------------
  // AW and the W-order FIFO
  // ---------------------------------------------------------------------------------------------
  logic        [NUM_CLIENTS-1:0] aw_req;
  logic        [NUM_CLIENTS-1:0] aw_gnt;
  logic        [   CLIENT_W-1:0] aw_idx;
  logic                          aw_skid_ready;
  logic                          order_ready;
  logic                          aw_go;
  hce_axi_ax_t                   aw_sel;
  hce_axi_ax_t                   aw_out;

  assign aw_req = {spill_aw_valid_i, cpl_aw_valid_i, data_aw_valid_i};
  assign aw_go  = aw_skid_ready && order_ready && grant_en && (|aw_req);

  hce_rr_arb #(
      .N(NUM_CLIENTS)
  ) u_aw_arb (
      .clk_i    (clk_i),
      .rst_ni   (port_rst_ni),
      .req_i    (aw_req),
      .accept_i (aw_go),
      .gnt_o    (aw_gnt),
      .gnt_idx_o(aw_idx)
  );

  always_comb begin
    case (aw_idx)
      2'd1:    aw_sel = cpl_aw_i;
      2'd2:    aw_sel = spill_aw_i;
      default: aw_sel = data_aw_i;
    endcase
  end

  assign data_aw_ready_o  = aw_skid_ready && order_ready && grant_en && aw_gnt[0];
  assign cpl_aw_ready_o   = aw_skid_ready && order_ready && grant_en && aw_gnt[1];
  assign spill_aw_ready_o = aw_skid_ready && order_ready && grant_en && aw_gnt[2];

  hce_skid_buf #(
      .WIDTH($bits(hce_axi_ax_t))
  ) u_aw_reg (
      .clk_i      (clk_i),
      .rst_ni     (port_rst_ni),
      .in_valid_i (aw_go),
      .in_ready_o (aw_skid_ready),
      .in_data_i  (aw_sel),
      .out_valid_o(m_axi_awvalid_o),
      .out_ready_i(m_axi_awready_i),
      .out_data_o (aw_out)
  );

  assign m_axi_awid_o    = aw_out.id;
  assign m_axi_awaddr_o  = aw_out.addr;
  assign m_axi_awlen_o   = aw_out.len;
  assign m_axi_awsize_o  = aw_out.size;
  assign m_axi_awburst_o = AXI_BURST_INCR;
  assign m_axi_awcache_o = 4'b0011;
  assign m_axi_awprot_o  = 3'b000;
  assign m_axi_awlock_o  = 1'b0;
  assign m_axi_awqos_o   = 4'b0000;

  w_order_t                 order_in;
  w_order_t                 order_head;
  logic                     order_push;
  logic                     order_pop;
  logic                     w_head_valid;
  logic     [ CLIENT_W-1:0] w_head;
  logic     [AXI_LEN_W-1:0] w_head_len;
  logic     [AXI_LEN_W-1:0] w_beat_q;  // beats of the head burst already taken
  logic                     w_in_ready;
  logic                     w_sel_valid;
  w_beat_t                  w_sel;
  logic                     w_take;

  assign order_in.client = aw_idx;
  assign w_idle          = !order_valid;
  assign order_in.len    = aw_sel.len;

  hce_sync_fifo #(
      .WIDTH($bits(w_order_t)),
      .DEPTH(W_ORDER_DEPTH)
  ) u_order_fifo (
      .clk_i      (clk_i),
      .rst_ni     (port_rst_ni),
      .in_valid_i (order_push),
      .in_ready_o (order_ready),
      .in_data_i  (order_in),
      .out_valid_o(order_valid),
      .out_ready_i(order_pop),
      .out_data_o (order_head),
      .count_o    ()
  );

  // The W head is the oldest granted AW without its WLAST; with the order FIFO empty it is the
  // client granted in this cycle, so a burst's first beat enters the W register together with
  // its AW. A one-beat burst that completes in its grant cycle never enters the FIFO.
  assign w_head_valid = order_valid || aw_go;
  assign w_head       = order_valid ? order_head.client : aw_idx;
  assign w_head_len   = order_valid ? order_head.len : aw_sel.len;
  assign order_pop    = order_valid && w_take && w_sel.last;
  assign order_push   = aw_go && !(!order_valid && w_take && w_sel.last);

  // While draining no client is at the head (its burst was dropped by the internal reset): the
  // owed beats are filler with WSTRB 0, and WLAST comes from the beat count against AxLEN.
  always_comb begin
    w_sel_valid = data_w_valid_i;
    w_sel.data  = data_w_data_i;
    w_sel.strb  = data_w_strb_i;
    w_sel.last  = data_w_last_i;
    if (drain_q) begin
      w_sel_valid = 1'b1;
      w_sel.data  = '0;
      w_sel.strb  = '0;
      w_sel.last  = (w_beat_q == w_head_len);
    end else if (w_head == 2'd1) begin
      w_sel_valid = cpl_w_valid_i;
      w_sel.data  = cpl_w_data_i;
      w_sel.strb  = cpl_w_strb_i;
      w_sel.last  = cpl_w_last_i;
    end else if (w_head == 2'd2) begin
      w_sel_valid = spill_w_valid_i;
      w_sel.data  = spill_w_data_i;
      w_sel.strb  = spill_w_strb_i;
      w_sel.last  = spill_w_last_i;
    end
  end

  assign w_take          = w_head_valid && w_sel_valid && w_in_ready;
  assign data_w_ready_o  = w_head_valid && w_in_ready && !drain_q && (w_head == 2'd0);
  assign cpl_w_ready_o   = w_head_valid && w_in_ready && !drain_q && (w_head == 2'd1);
  assign spill_w_ready_o = w_head_valid && w_in_ready && !drain_q && (w_head == 2'd2);

  always_ff @(posedge clk_i or negedge port_rst_ni) begin
    if (!port_rst_ni) begin
      w_beat_q <= '0;
    end else if (w_take) begin
      w_beat_q <= w_sel.last ? '0 : w_beat_q + AXI_LEN_W'(1);
    end
  end

  // W port register: an output register and a skid register, as hce_skid_buf. Every beat in
  // them was taken from its client before an internal reset (the guard waits for the W bursts
  // of granted AWs), so it leaves unchanged.
  logic    w_skid_valid_q;
  w_beat_t w_skid_q;
  w_beat_t w_out_q;
  logic    w_out_free;
  logic    w_out_load_skid;
  logic    w_out_load_in;
  logic    w_skid_load;

  assign w_in_ready      = !w_skid_valid_q;
  assign w_out_free      = !w_out_valid_q || m_axi_wready_i;
  assign w_out_load_skid = w_out_free && w_skid_valid_q;
  assign w_out_load_in   = w_out_free && !w_skid_valid_q && w_take;
  assign w_skid_load     = !w_out_free && w_take;

  always_ff @(posedge clk_i or negedge port_rst_ni) begin
    if (!port_rst_ni) begin
      w_out_valid_q  <= 1'b0;
      w_skid_valid_q <= 1'b0;
    end else begin
      if (w_out_free) begin
        w_out_valid_q <= w_skid_valid_q || w_take;
      end
      if (w_out_load_skid) begin
        w_skid_valid_q <= 1'b0;
      end else if (w_skid_load) begin
        w_skid_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_out_load_skid) begin
      w_out_q <= w_skid_q;
    end else if (w_out_load_in) begin
      w_out_q <= w_sel;
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_skid_load) begin
      w_skid_q <= w_sel;
    end
  end

  assign m_axi_wvalid_o = w_out_valid_q;
  assign m_axi_wdata_o  = w_out_q.data;
  assign m_axi_wstrb_o  = w_out_q.strb;
  assign m_axi_wlast_o  = w_out_q.last;

  // ---------------------------------------------------------------------------------------------
  // B: routed by ID class through a fall-through hold register, as R: BREADY is the flop "hold
  // register empty", so it depends neither on BID nor on BRESP. The write DMA always accepts;
  // the completion writer holds a response only while an error record is due and its error
  // register is full, and that response then waits in the hold register.
  // ---------------------------------------------------------------------------------------------
  hce_axi_b_t    b_hold_rsp_q;
  hce_axi_b_t    b_port;
  hce_axi_b_t    b_cur;
  logic          b_cur_valid;
  logic          b_cur_ready;
  hce_id_class_e b_class;

  assign b_port.id      = m_axi_bid_i;
  assign b_port.resp    = m_axi_bresp_i;

  assign m_axi_bready_o = !b_hold_q;
  assign b_cur_valid    = b_hold_q || m_axi_bvalid_i;
  assign b_cur          = b_hold_q ? b_hold_rsp_q : b_port;
  assign b_class        = hce_id_class_e'(b_cur.id[AXI_ID_W-1-:2]);

  // While draining, every response belongs to a write issued before the internal reset: it is
  // taken and dropped.
  always_comb begin
    data_b_valid_o  = 1'b0;
    cpl_b_valid_o   = 1'b0;
    spill_b_valid_o = 1'b0;
    b_cur_ready     = 1'b1;
    if (!drain_q) begin
      case (b_class)
        IDC_DATA: begin
          data_b_valid_o = b_cur_valid;
          b_cur_ready    = data_b_ready_i;
        end
        IDC_DESC: begin
          cpl_b_valid_o = b_cur_valid;
          b_cur_ready   = cpl_b_ready_i;
        end
        IDC_SPILL: begin
          spill_b_valid_o = b_cur_valid;
          b_cur_ready     = spill_b_ready_i;
        end
        default: b_cur_ready = 1'b1;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge port_rst_ni) begin
    if (!port_rst_ni) begin
      b_hold_q <= 1'b0;
    end else begin
      b_hold_q <= b_cur_valid && !b_cur_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!b_hold_q && m_axi_bvalid_i && !b_cur_ready) begin
      b_hold_rsp_q <= b_port;
    end
  end

  assign data_b_o  = b_cur;
  assign cpl_b_o   = b_cur;
  assign spill_b_o = b_cur;

endmodule
