// hce_cluster_cg: idle clock gate of one core cluster (on the cluster's free-running eclk).
// Function : gates the cluster's clock through hce_tech_clkgate while the cluster is idle
//            (idle_i: no job on either lane, no save or restore, no node-stack sweep, nothing
//            in the output register; every unit reports idle) and no input event needs it
//            (wake_i). Wake events are the dispatcher's job offer, an abort or key kill, any
//            response or beat, an armed injection and enabled node-stack scrubbing. The
//            enable is combinational, so the edge that ends the cycle of a wake event is
//            never gated: an offer is taken at the same edge as on an ungated clock.
//            disable_i (EREG_CG_CTRL) keeps the clock running. gated_o is high in a cycle
//            whose closing edge is gated (the per-core gated-cycle counter counts it).
// Latency  : none: the enable of an edge is decided in the cycle before it; the library cell
//            latches it while clk_i is low, so the gated clock never glitches.
// Handshake: none (levels).
module hce_cluster_cg (
    input  logic clk_i,      // free-running eclk
    input  logic rst_ni,     // eclk reset, active low
    // Gating control
    input  logic disable_i,  // EREG_CG_CTRL.disable: clock always on
    input  logic test_en_i,  // scan enable: clock on
    // Cluster state
    input  logic idle_i,     // every unit of the cluster idle (from the gated flops)
    input  logic wake_i,     // an input event this cycle
    input  logic hold_i,     // a level the units must see rise and fall (injection arm)
    // Gated clock
    output logic clk_o,      // cluster clock
    output logic gated_o     // this cycle's closing edge is gated
);

  logic rst_q;  // clock on in the first cycle after reset
  logic hold_q;  // hold_i in the previous cycle: the edge after it falls is not gated
  logic en;

  // The reset is asynchronous; the clock runs in reset and in the cycle after it, so that
  // every unit's first edge out of reset is seen.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rst_q  <= 1'b1;
      hold_q <= 1'b0;
    end else begin
      rst_q  <= 1'b0;
      hold_q <= hold_i;
    end
  end

  assign en      = disable_i || !rst_ni || rst_q || !idle_i || wake_i || hold_i || hold_q;
  assign gated_o = !en;

  hce_tech_clkgate u_clkgate (
      .clk_i    (clk_i),
      .en_i     (en),
      .test_en_i(test_en_i),
      .clk_o    (clk_o)
  );

endmodule
