// hce_tech_sync_cell: two-flop synchronizer, behavioral generic model.
// Function : q_o follows d_i through two flops in clk_i's domain; both flops reset to 0.
//            The integrator replaces this model with the library's synchronizer cell (or two
//            flops placed together with no logic between them and marked don't-touch).
// Latency  : 2 clk_i cycles (plus up to one cycle of metastability resolution uncertainty).
// Handshake: none; d_i may change at any time (asynchronous input).
module hce_tech_sync_cell (
    input  logic clk_i,   // destination clock
    input  logic rst_ni,  // asynchronous reset, active low (both flops to 0)
    input  logic d_i,     // asynchronous input
    output logic q_o      // synchronized output
);

  logic sync_meta_q;
  logic sync_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_meta_q <= 1'b0;
      sync_out_q  <= 1'b0;
    end else begin
      sync_meta_q <= d_i;
      sync_out_q  <= sync_meta_q;
    end
  end

  assign q_o = sync_out_q;

endmodule
