// hce_tech_clkgate: integrated clock gate, behavioral generic model.
// Function : clk_o = clk_i gated by (en_i | test_en_i), with the enable latched while clk_i is
//            low so clk_o never glitches. The integrator replaces this model with the
//            library's integrated clock-gating cell.
// Latency  : en_i sampled in the low phase before the rising edge it gates.
// Handshake: none. test_en_i forces the clock on for scan shift.
module hce_tech_clkgate (
    input  logic clk_i,      // clock in
    input  logic en_i,       // functional enable, from the clk_i domain
    input  logic test_en_i,  // scan enable: forces the clock on
    output logic clk_o       // gated clock
);

  logic en_latch;

  always_latch begin
    if (!clk_i) begin
      en_latch = en_i | test_en_i;
    end
  end

  assign clk_o = clk_i & en_latch;

endmodule
