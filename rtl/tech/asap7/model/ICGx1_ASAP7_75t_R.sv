// ICGx1_ASAP7_75t_R: simulation model of the ASAP7 integrated clock gate for the Verilator view
// of the gate-level netlist (Yosys drops the cell when it reads the liberty, which gives it a
// clock-gating state table rather than a function).
// Function : the liberty's latch_posedge_precontrol: ENA | SE is latched while CLK is low and
//            GCLK = CLK & latched enable, so GCLK never glitches while CLK is high.
// Latency  : none (the enable of a rising edge is the value before that edge).
// Handshake: none.
module ICGx1_ASAP7_75t_R (
    input  logic CLK,  // clock in
    input  logic ENA,  // functional enable
    input  logic SE,   // scan enable
    output logic GCLK  // gated clock
);

  logic en_latched;

  always_latch begin
    if (!CLK) en_latched = ENA | SE;
  end

  assign GCLK = CLK & en_latched;

endmodule
