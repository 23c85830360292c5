// hce_tech_ram_2p: two-port (1R1W) synchronous RAM, one clock, behavioral generic model.
// Function : one write port and one read port. A read of the address written in the same
//            cycle returns the old word in this model; macros differ, so callers must not
//            read a word in the cycle it is written. No write mask, no reset of the contents.
//            The integrator replaces this model with a register-file or RAM macro (ASAP7
//            fakeregfile for the reference flow) of the same WIDTH and DEPTH.
// Latency  : read data on rd_data_o 1 cycle after rd_en_i; held until the next read.
// Handshake: none; both ports take a request every cycle their enable is high.
module hce_tech_ram_2p #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,      // clock
    // Write port
    input  logic              wr_en_i,    // write enable
    input  logic [ADDR_W-1:0] wr_addr_i,  // write address, < DEPTH
    input  logic [ WIDTH-1:0] wr_data_i,  // write data
    // Read port
    input  logic              rd_en_i,    // read enable
    input  logic [ADDR_W-1:0] rd_addr_i,  // read address, < DEPTH
    output logic [ WIDTH-1:0] rd_data_o   // read data, 1 cycle after rd_en_i
);

  if (WIDTH < 1) begin : gen_err_width
    $error("hce_tech_ram_2p: WIDTH must be at least 1");
  end
  if (DEPTH < 2) begin : gen_err_depth
    $error("hce_tech_ram_2p: DEPTH must be at least 2");
  end

  logic [WIDTH-1:0] mem_q     [DEPTH];
  logic [WIDTH-1:0] rd_data_q;

  always_ff @(posedge clk_i) begin
    if (wr_en_i) begin
      mem_q[wr_addr_i] <= wr_data_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      rd_data_q <= mem_q[rd_addr_i];
    end
  end

  assign rd_data_o = rd_data_q;

endmodule
