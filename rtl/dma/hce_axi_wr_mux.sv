// hce_axi_wr_mux: write channels of the AXI4 manager port (AW arbitration and port register,
//                 W ordering and port register, B routing by ID class).
// Function : AW: round robin among the write DMA, the completion writer and the spill writes
//            while grant_en_i; the granted AW's client and AxLEN enter a W-order FIFO, and W
//            beats come only from the client at its head (or, with it empty, the one granted in
//            this cycle) until WLAST, in AW order. B: routed by ID class by hce_axi_rsp_route
//            (fall-through hold register, BREADY its "empty" flop); while drain_i every response
//            is taken and dropped, and W beats still owed are sent with WSTRB 0 (the port guard lets no
//            internal reset assert while a granted AW owes a beat, so this is a safeguard).
// Latency  : AW and W 1 cycle (port registers); a burst's first W beat can leave with its AW;
//            B combinational to the client while the hold register is empty.
// Handshake: AXI valid/ready; a client's ready is high only when it is granted (AW) or at the
//            W-order head (W), never while draining; no port output depends on a port input in
//            the same cycle.
module hce_axi_wr_mux
  import hce_pkg::*;
#(
    parameter int unsigned AXI_DATA_W = 128,
    parameter int unsigned W_ORDER_DEPTH = 8,
    localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8
) (
    input  logic                         clk_i,             // aclk
    input  logic                         port_rst_ni,       // port reset (aresetn), active low
    // Port guard
    input  logic                         grant_en_i,        // AW may be granted
    input  logic                         drain_i,           // drain after an internal reset
    output logic                         order_valid_o,     // a granted AW owes W beats
    output logic                         w_out_valid_o,     // a W beat is offered on the port
    output logic                         b_hold_o,          // a B response waits in the register
    output logic                         wr_skid_o,         // AW or W beat in a skid entry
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
    output logic                         m_axi_bready_o     // ready
);

  localparam int unsigned NUM_CLIENTS = 3;  // index 0 data, 1 record, 2 spill
  localparam int unsigned CLIENT_W = 2;

  if (AXI_DATA_W != 64 && AXI_DATA_W != 128) begin : gen_err_data_w
    $error("hce_axi_wr_mux: AXI_DATA_W must be 64 or 128");
  end
  if (W_ORDER_DEPTH < 2) begin : gen_err_order
    $error("hce_axi_wr_mux: W_ORDER_DEPTH must be at least 2");
  end

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [BEAT_BYTES-1:0] strb;
    logic                  last;
  } w_beat_t;

  typedef struct packed {
    logic [CLIENT_W-1:0]  client;
    logic [AXI_LEN_W-1:0] len;
  } w_order_t;

  logic                          order_valid;
  logic                          w_out_valid_q;
  logic                          b_hold;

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
  assign aw_go  = aw_skid_ready && order_ready && grant_en_i && (|aw_req);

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

  assign data_aw_ready_o  = aw_skid_ready && order_ready && grant_en_i && aw_gnt[0];
  assign cpl_aw_ready_o   = aw_skid_ready && order_ready && grant_en_i && aw_gnt[1];
  assign spill_aw_ready_o = aw_skid_ready && order_ready && grant_en_i && aw_gnt[2];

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
    if (drain_i) begin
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
  assign data_w_ready_o  = w_head_valid && w_in_ready && !drain_i && (w_head == 2'd0);
  assign cpl_w_ready_o   = w_head_valid && w_in_ready && !drain_i && (w_head == 2'd1);
  assign spill_w_ready_o = w_head_valid && w_in_ready && !drain_i && (w_head == 2'd2);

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
  // B: routed by ID class through the response router's fall-through hold register, as R: BREADY
  // is its flop "hold register empty", so it depends neither on BID nor on BRESP. The write DMA
  // always accepts; the completion writer holds a response only while an error record is due
  // and its error register is full, and that response then waits in the hold register.
  // ---------------------------------------------------------------------------------------------
  hce_axi_b_t       b_port;
  hce_axi_b_t       b_cur;
  logic       [2:0] b_cl_valid;

  assign b_port.id   = m_axi_bid_i;
  assign b_port.resp = m_axi_bresp_i;

  hce_axi_rsp_route #(
      .WIDTH($bits(hce_axi_b_t))
  ) u_b_route (
      .clk_i       (clk_i),
      .rst_ni      (port_rst_ni),
      .drain_i     (drain_i),
      .port_valid_i(m_axi_bvalid_i),
      .port_ready_o(m_axi_bready_o),
      .port_data_i (b_port),
      .hold_o      (b_hold),
      .cl_valid_o  (b_cl_valid),
      .cl_ready_i  ({spill_b_ready_i, cpl_b_ready_i, data_b_ready_i}),
      .cl_data_o   (b_cur)
  );

  assign data_b_valid_o  = b_cl_valid[0];
  assign cpl_b_valid_o   = b_cl_valid[1];
  assign spill_b_valid_o = b_cl_valid[2];
  assign data_b_o        = b_cur;
  assign cpl_b_o         = b_cur;
  assign spill_b_o       = b_cur;

  assign order_valid_o   = order_valid;
  assign w_out_valid_o   = w_out_valid_q;
  assign b_hold_o        = b_hold;
  assign wr_skid_o       = !aw_skid_ready || w_skid_valid_q;

endmodule
