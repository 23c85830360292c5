// hce_rst_sync: reset synchronizer with N_IN asynchronous reset inputs.
// Function : rst_no goes low asynchronously as soon as any arst_ni bit is low and goes high
//            synchronously, two clk_i rising edges after the last input was released. Used to
//            combine a domain's own reset with the other domain's reset.
// Latency  : assertion immediate (combinational through the flops' asynchronous reset);
//            release after 2 clk_i cycles.
// Handshake: none. The AND of the inputs is only a reset (asynchronous assertion); the release
//            edge is timed by the synchronizer flops.
module hce_rst_sync #(
    parameter int unsigned N_IN = 1
) (
    input  logic            clk_i,    // clock of the domain the reset is released in
    input  logic [N_IN-1:0] arst_ni,  // asynchronous resets, active low
    output logic            rst_no    // synchronized reset, active low
);

  if (N_IN < 1) begin : gen_err_n_in
    $error("hce_rst_sync: N_IN must be at least 1");
  end

  logic rst_any_n;

  assign rst_any_n = &arst_ni;

  hce_tech_sync_cell u_sync_cell (
      .clk_i (clk_i),
      .rst_ni(rst_any_n),
      .d_i   (1'b1),
      .q_o   (rst_no)
  );

endmodule
