// hce_axi_guard: port guard of the AXI4 manager port for the block's internal resets.
// Function : an engine reset request (port_req_i, eresetn synchronized to aclk) sets the stop
//            flag: from the next cycle no AR or AW is granted, while everything granted finishes
//            with its clients still running (each client holds a granted burst's W beats). Once
//            no granted AW owes a W beat and every granted AR, AW and taken W beat is offered on
//            the port (no skid entry is full), the acknowledge flop is set; it requests the
//            internal reset (hce_reset), which therefore asserts from a flop at an aclk edge and
//            never changes a signal the port registers sample. The acknowledge holds until the
//            request is gone. Both flops are on the port reset and come out of it set, so the
//            internal reset is held until the request is seen released. The internal reset sets
//            the drain flag: nothing is granted and every R and B is dropped by the channel muxes
//            until no read or write issued before it is outstanding and nothing is offered.
// Latency  : request to stop 1 cycle; stop to acknowledge 1 cycle after the last owed W beat
//            left its client; drain ends 1 cycle after the last outstanding response.
// Handshake: port_req_i / port_ack_o four-phase (the acknowledge falls after the request).
module hce_axi_guard #(
    parameter int unsigned RD_OUT_MAX = 52,  // reads that can be outstanding at once
    parameter int unsigned WR_OUT_MAX = 20   // writes that can be outstanding at once
) (
    input  logic clk_i,            // aclk
    input  logic rst_ni,           // aclk internal reset, active low
    input  logic port_rst_ni,      // port reset (aresetn), active low
    // Reset handshake with hce_reset
    input  logic port_req_i,       // engine reset requested
    output logic port_ack_o,       // stopped: the internal reset may assert
    // To the channel muxes
    output logic grant_en_o,       // AR and AW may be granted
    output logic drain_o,          // drop responses of transactions from before the reset
    // Port handshakes and state
    input  logic m_axi_arvalid_i,  // AR offered
    input  logic m_axi_arready_i,  // AR ready
    input  logic m_axi_rvalid_i,   // R beat
    input  logic m_axi_rready_i,   // R ready
    input  logic m_axi_rlast_i,    // R last beat
    input  logic m_axi_awvalid_i,  // AW offered
    input  logic m_axi_awready_i,  // AW ready
    input  logic m_axi_bvalid_i,   // B response
    input  logic m_axi_bready_i,   // B ready
    input  logic w_out_valid_i,    // a W beat is offered
    input  logic order_valid_i,    // a granted AW owes W beats from its client
    input  logic r_hold_i,         // an R beat waits in the hold register
    input  logic b_hold_i,         // a B response waits in the hold register
    input  logic skid_i            // a granted AR or AW, or a taken W beat, is not offered
);

  localparam int unsigned RdOutW = $clog2(RD_OUT_MAX + 1);
  localparam int unsigned WrOutW = $clog2(WR_OUT_MAX + 1);

  if (RD_OUT_MAX < 1 || WR_OUT_MAX < 1) begin : gen_err_out
    $error("hce_axi_guard: RD_OUT_MAX and WR_OUT_MAX must be at least 1");
  end

  logic              stop_q;
  logic              ack_q;
  logic              drain_q;
  logic              drain_done;
  logic [RdOutW-1:0] rd_out_q;
  logic [WrOutW-1:0] wr_out_q;
  logic              ar_hs;
  logic              r_last_hs;
  logic              aw_hs;
  logic              b_hs;

  // ---------------------------------------------------------------------------------------------
  // Reset handshake: stop granting, wait for the owed W beats, acknowledge until released
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge port_rst_ni) begin
    if (!port_rst_ni) begin
      stop_q <= 1'b1;
      ack_q  <= 1'b1;
    end else begin
      stop_q <= port_req_i || (stop_q && !(ack_q && !port_req_i));
      ack_q  <= stop_q && (ack_q ? port_req_i : !order_valid_i && !skid_i);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Outstanding transactions, counted on port handshakes only (port reset)
  // ---------------------------------------------------------------------------------------------
  assign ar_hs     = m_axi_arvalid_i && m_axi_arready_i;
  assign r_last_hs = m_axi_rvalid_i && m_axi_rready_i && m_axi_rlast_i;
  assign aw_hs     = m_axi_awvalid_i && m_axi_awready_i;
  assign b_hs      = m_axi_bvalid_i && m_axi_bready_i;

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

  // ---------------------------------------------------------------------------------------------
  // Drain after an internal reset: until every response owed to a transaction issued before it
  // has been taken and nothing is offered or owed
  // ---------------------------------------------------------------------------------------------
  assign drain_done = (rd_out_q == '0) && (wr_out_q == '0) && !m_axi_arvalid_i &&
      !m_axi_awvalid_i && !order_valid_i && !w_out_valid_i && !r_hold_i && !b_hold_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q <= 1'b1;
    end else if (drain_q && drain_done) begin
      drain_q <= 1'b0;
    end
  end

  assign port_ack_o = ack_q;
  assign grant_en_o = !drain_q && !stop_q;
  assign drain_o    = drain_q;

endmodule
