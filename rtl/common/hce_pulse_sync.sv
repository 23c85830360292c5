// hce_pulse_sync: single-cycle pulse crossing between two clock domains (toggle method).
// Function : each src_pulse_i cycle toggles a source flop; the toggle is synchronized with
//            hce_sync_2ff and each change gives a one-cycle dst_pulse_o.
// Latency  : 1 src_clk_i cycle plus 2 to 3 dst_clk_i cycles.
// Handshake: none. Two source pulses must be at least 2 dst_clk_i periods plus 2 src_clk_i
//            periods apart, or they merge; use hce_req_ack_sync or hce_async_fifo where
//            pulses may come faster. Both resets must be asserted together.
module hce_pulse_sync (
    // Source domain
    input  logic src_clk_i,    // source clock
    input  logic src_rst_ni,   // source reset, asynchronous, active low
    input  logic src_pulse_i,  // one-cycle pulse
    // Destination domain
    input  logic dst_clk_i,    // destination clock
    input  logic dst_rst_ni,   // destination reset, asynchronous, active low
    output logic dst_pulse_o   // one-cycle pulse
);

  logic src_toggle_q;
  logic dst_toggle_sync;
  logic dst_toggle_q;

  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      src_toggle_q <= 1'b0;
    end else if (src_pulse_i) begin
      src_toggle_q <= ~src_toggle_q;
    end
  end

  hce_sync_2ff #(
      .WIDTH(1)
  ) u_sync_toggle (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_ni),
      .d_i   (src_toggle_q),
      .q_o   (dst_toggle_sync)
  );

  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      dst_toggle_q <= 1'b0;
    end else begin
      dst_toggle_q <= dst_toggle_sync;
    end
  end

  assign dst_pulse_o = dst_toggle_sync ^ dst_toggle_q;

endmodule
