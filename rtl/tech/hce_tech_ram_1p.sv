// hce_tech_ram_1p: single-port synchronous RAM, behavioral generic model.
// Function : one port; on req_i && we_i the word at addr_i is written with wdata_i, on
//            req_i && !we_i it is read. No write mask, no reset of the contents (a RAM macro
//            has none): readers must write a word before reading it. The integrator replaces
//            this model with a RAM macro (ASAP7 fakeram for the reference flow) of the same
//            WIDTH and DEPTH.
// Latency  : read data on rdata_o 1 cycle after the read request; held until the next read.
// Handshake: none; a request is taken every cycle req_i is high.
module hce_tech_ram_1p #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,    // clock
    // Port
    input  logic              req_i,    // access request
    input  logic              we_i,     // 1: write, 0: read
    input  logic [ADDR_W-1:0] addr_i,   // word address, < DEPTH
    input  logic [ WIDTH-1:0] wdata_i,  // write data
    output logic [ WIDTH-1:0] rdata_o   // read data, 1 cycle after a read request
);

  if (WIDTH < 1) begin : gen_err_width
    $error("hce_tech_ram_1p: WIDTH must be at least 1");
  end
  if (DEPTH < 2) begin : gen_err_depth
    $error("hce_tech_ram_1p: DEPTH must be at least 2");
  end

  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (req_i && we_i) begin
      mem_q[addr_i] <= wdata_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_i && !we_i) begin
      rdata_q <= mem_q[addr_i];
    end
  end

  assign rdata_o = rdata_q;

endmodule
