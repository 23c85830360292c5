// hce_reset: reset structure of the two clock domains.
// Function : arst_no (aclk domain) and erst_no (eclk domain) are asserted asynchronously while
//            either raw reset (aresetn or eresetn) is low and released synchronously, two clock
//            edges of the domain after both raw resets are high. Both sides of every
//            clock-domain crossing are therefore in reset together, which the crossings
//            require, and a reset of either domain under traffic clears the whole block.
//            arst_port_no, for the AXI4 manager port registers and the port guard in
//            hce_axi_mux, follows aresetn only: an engine-domain reset leaves the port, which the
//            SoC interconnect still drives, to finish its handshakes and drain its responses.
// Latency  : assertion immediate; release after two edges of the domain's own clock.
// Handshake: none.
module hce_reset (
    // Bus domain
    input  logic aclk_i,
    input  logic aresetn_i,
    output logic arst_no,       // aclk domain, either raw reset
    output logic arst_port_no,  // AXI4 manager port registers, aresetn only
    // Engine domain
    input  logic eclk_i,
    input  logic eresetn_i,
    output logic erst_no
);

  hce_rst_sync #(
      .N_IN(2)
  ) u_arst_sync (
      .clk_i  (aclk_i),
      .arst_ni({eresetn_i, aresetn_i}),
      .rst_no (arst_no)
  );

  hce_rst_sync #(
      .N_IN(1)
  ) u_arst_port_sync (
      .clk_i  (aclk_i),
      .arst_ni(aresetn_i),
      .rst_no (arst_port_no)
  );

  hce_rst_sync #(
      .N_IN(2)
  ) u_erst_sync (
      .clk_i  (eclk_i),
      .arst_ni({aresetn_i, eresetn_i}),
      .rst_no (erst_no)
  );

endmodule
