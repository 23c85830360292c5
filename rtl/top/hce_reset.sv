// hce_reset: reset structure of the two clock domains.
// Function : arst_port_no (AXI4 manager port registers and the port guard) follows aresetn only.
//            eresetn is a reset request: it is synchronized into aclk (port_req_o) for the port
//            guard in hce_axi_mux, which stops granting, lets granted W bursts finish and raises
//            port_ack_i; arst_no (aclk domain) asserts while aresetn is low or port_ack_i is
//            high, so it asserts from a flop, at an aclk edge, and no port register samples a
//            signal that it changes. erst_no (eclk domain) asserts while aresetn or arst_no is
//            low, so both sides of every crossing are in reset together. Each releases two edges
//            of its own clock after its inputs are released.
// Latency  : aresetn: assertion immediate. eresetn: port_req_o 2 aclk edges after it falls;
//            arst_no when the guard acknowledges; erst_no with arst_no. Release: 2 edges of the
//            domain's clock after the last input (arst_no, then erst_no).
// Handshake: port_req_o / port_ack_i: the guard holds port_ack_i until port_req_o is low; the
//            synchronizer reads "requested" while the port reset is asserted.
module hce_reset (
    // Bus domain
    input  logic aclk_i,
    input  logic aresetn_i,
    output logic arst_no,       // aclk domain: aresetn, or the guard's acknowledge
    output logic arst_port_no,  // AXI4 manager port registers and port guard, aresetn only
    output logic port_req_o,    // engine reset requested (eresetn low, synchronized to aclk)
    input  logic port_ack_i,    // port guard stopped: the aclk domain may enter reset
    // Engine domain
    input  logic eclk_i,
    input  logic eresetn_i,
    output logic erst_no
);

  logic eresetn_a;  // eresetn synchronized to aclk

  hce_rst_sync #(
      .N_IN(1)
  ) u_arst_port_sync (
      .clk_i  (aclk_i),
      .arst_ni(aresetn_i),
      .rst_no (arst_port_no)
  );

  hce_sync_2ff #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_ereq_sync (
      .clk_i (aclk_i),
      .rst_ni(arst_port_no),
      .d_i   (eresetn_i),
      .q_o   (eresetn_a)
  );

  assign port_req_o = !eresetn_a;

  hce_rst_sync #(
      .N_IN(2)
  ) u_arst_sync (
      .clk_i  (aclk_i),
      .arst_ni({!port_ack_i, aresetn_i}),
      .rst_no (arst_no)
  );

  hce_rst_sync #(
      .N_IN(2)
  ) u_erst_sync (
      .clk_i  (eclk_i),
      .arst_ni({arst_no, aresetn_i}),
      .rst_no (erst_no)
  );

endmodule
