// hce_asap7_ram_model: simulation model of an ASAP7 fakeram7 macro (one port, no write mask).
// Function : WORDS x BITS array. On clk with ce_in: we_in writes wd_in to the addressed word,
//            else rd_out takes the addressed word. The macro's liberty gives pins and timing
//            only, so this model is pessimistic where the behaviour is not given: rd_out is
//            unknown after a cycle without a read (idle or write) and after an unknown address
//            or enable; an unknown enable, write enable or write address makes the array
//            unknown.
// Latency  : read data 1 cycle after the read (clock to output 218 ps in the liberty).
// Handshake: none.
module hce_asap7_ram_model #(
    parameter int unsigned WORDS = 64,
    parameter int unsigned BITS  = 64
) (
    input  logic                     clk,
    input  logic                     ce_in,
    input  logic                     we_in,
    input  logic [$clog2(WORDS)-1:0] addr_in,
    input  logic [         BITS-1:0] wd_in,
    output logic [         BITS-1:0] rd_out
);

  logic [BITS-1:0] mem[WORDS];

  always @(posedge clk) begin
    if ($isunknown(ce_in) || (ce_in && ($isunknown(we_in) || $isunknown(addr_in)))) begin
      for (int unsigned i = 0; i < WORDS; i++) begin
        mem[i] <= 'x;
      end
      rd_out <= 'x;
    end else if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
      rd_out <= 'x;
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
