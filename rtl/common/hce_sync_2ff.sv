// hce_sync_2ff: multi-bit two-flop synchronizer built from hce_tech_sync_cell.
// Function : each bit of d_i is synchronized independently into clk_i's domain; bits reset to
//            RESET_VALUE (a bit with reset value 1 is inverted around the cell, whose reset
//            value is 0). Only for single-bit signals or multi-bit codes of which at most one
//            bit changes between samples (Gray-coded pointers); never for binary buses.
// Latency  : 2 clk_i cycles.
// Handshake: none; d_i must come straight from a flop of the source domain (no glitches).
module hce_sync_2ff #(
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk_i,   // destination clock
    input  logic             rst_ni,  // destination reset, asynchronous, active low
    input  logic [WIDTH-1:0] d_i,     // asynchronous input, from source-domain flops
    output logic [WIDTH-1:0] q_o      // synchronized output
);

  if (WIDTH < 1) begin : gen_err_width
    $error("hce_sync_2ff: WIDTH must be at least 1");
  end

  for (genvar b = 0; b < WIDTH; b++) begin : gen_bit
    logic cell_q;

    hce_tech_sync_cell u_sync_cell (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .d_i   (d_i[b] ^ RESET_VALUE[b]),
        .q_o   (cell_q)
    );

    assign q_o[b] = cell_q ^ RESET_VALUE[b];
  end

endmodule
