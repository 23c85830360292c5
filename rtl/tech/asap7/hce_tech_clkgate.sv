// hce_tech_clkgate: integrated clock gate, ASAP7 version (ICGx1_ASAP7_75t_R).
// Function : clk_o = clk_i gated by (en_i | test_en_i); the library cell latches the enable
//            while clk_i is low (latch_posedge_precontrol), so clk_o never glitches. Same
//            ports and behaviour as the generic model in rtl/tech.
// Latency  : en_i sampled in the low phase before the rising edge it gates (the cell's
//            clock-gating setup check times it).
// Handshake: none. test_en_i forces the clock on for scan shift.
module hce_tech_clkgate (
    input  logic clk_i,      // clock in
    input  logic en_i,       // functional enable, from the clk_i domain
    input  logic test_en_i,  // scan enable: forces the clock on
    output logic clk_o       // gated clock
);

  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk_i),
      .ENA (en_i),
      .SE  (test_en_i),
      .GCLK(clk_o)
  );

endmodule
