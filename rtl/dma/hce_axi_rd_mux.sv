// hce_axi_rd_mux: read channels of the AXI4 manager port (AR arbitration, AR port register, R
//                 routing by ID class).
// Function : AR: round robin among the read DMA, the queue manager and the spill reads while
//            grant_en_i; the granted request waits in the AR port register (output and skid
//            entry) until ARREADY. While drain_i the skid entry, granted but never offered, is
//            dropped. R: routed by ID class (ID bits 5:4) by hce_axi_rsp_route (fall-through
//            hold register, RREADY its flop "empty"; while drain_i every beat is taken and
//            dropped; the reserved class is dropped). Fixed INCR, cache 4'b0011, prot, lock, QoS.
// Latency  : AR 1 cycle (port register); R combinational to the client while the hold register
//            is empty.
// Handshake: AXI valid/ready; a client's AR ready is high only when it is granted; no port output
//            depends on a port input in the same cycle.
module hce_axi_rd_mux
  import hce_pkg::*;
#(
    parameter int unsigned AXI_DATA_W = 128
) (
    input  logic                         clk_i,             // aclk
    input  logic                         port_rst_ni,       // port reset (aresetn), active low
    // Port guard
    input  logic                         grant_en_i,        // AR may be granted
    input  logic                         drain_i,           // drain after an internal reset
    output logic                         r_hold_o,          // an R beat waits in the register
    output logic                         ar_skid_o,         // a granted AR is not offered yet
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

  localparam int unsigned NUM_CLIENTS = 3;  // index 0 data, 1 descriptor, 2 spill
  localparam int unsigned CLIENT_W = 2;

  if (AXI_DATA_W != 64 && AXI_DATA_W != 128) begin : gen_err_data_w
    $error("hce_axi_rd_mux: AXI_DATA_W must be 64 or 128");
  end

  logic                          r_hold;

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
  assign ar_go  = ar_skid_ready && grant_en_i && (|ar_req);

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

  assign data_ar_ready_o  = ar_skid_ready && grant_en_i && ar_gnt[0];
  assign desc_ar_ready_o  = ar_skid_ready && grant_en_i && ar_gnt[1];
  assign spill_ar_ready_o = ar_skid_ready && grant_en_i && ar_gnt[2];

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
  assign ar_out_load_skid = ar_out_free && ar_skid_valid_q && !drain_i;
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
      if (drain_i || ar_out_load_skid) begin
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
  // R: routed by ID class through the response router's fall-through hold register (RREADY is
  // its flop "hold register empty"). Every read client reserves room for a burst's beats before
  // it issues the AR (reorder-buffer slot, prefetch slot), so its ready is high and no beat is
  // ever held in the engine; each client registers the beat itself.
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    hce_axi_r_t            r;
    logic [AXI_DATA_W-1:0] data;
  } r_beat_t;

  r_beat_t       r_port;
  r_beat_t       r_cur;
  logic    [2:0] r_cl_valid;

  assign r_port.r.id   = m_axi_rid_i;
  assign r_port.r.resp = m_axi_rresp_i;
  assign r_port.r.last = m_axi_rlast_i;
  assign r_port.data   = m_axi_rdata_i;

  hce_axi_rsp_route #(
      .WIDTH($bits(r_beat_t))
  ) u_r_route (
      .clk_i       (clk_i),
      .rst_ni      (port_rst_ni),
      .drain_i     (drain_i),
      .port_valid_i(m_axi_rvalid_i),
      .port_ready_o(m_axi_rready_o),
      .port_data_i (r_port),
      .hold_o      (r_hold),
      .cl_valid_o  (r_cl_valid),
      .cl_ready_i  ({spill_r_ready_i, desc_r_ready_i, data_r_ready_i}),
      .cl_data_o   (r_cur)
  );

  assign data_r_valid_o  = r_cl_valid[0];
  assign desc_r_valid_o  = r_cl_valid[1];
  assign spill_r_valid_o = r_cl_valid[2];
  assign data_r_o        = r_cur.r;
  assign desc_r_o        = r_cur.r;
  assign spill_r_o       = r_cur.r;
  assign data_r_data_o   = r_cur.data;
  assign desc_r_data_o   = r_cur.data;
  assign spill_r_data_o  = r_cur.data;
  assign r_hold_o        = r_hold;
  assign ar_skid_o       = ar_skid_valid_q;

endmodule
