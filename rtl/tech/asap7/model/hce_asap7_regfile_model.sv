// hce_asap7_regfile_model: simulation model of an ASAP7 fakeregfile macro (1R1W, two clocks).
// Function : WORDS x BITS array. Write on wclk when wen_in: the bits of wmask_in take wdata_in.
//            Read on rclk when ren_in: rdata_out takes the addressed word. The macro's liberty
//            gives pins and timing only, so this model is pessimistic where the behaviour is not
//            given: rdata_out is unknown after a cycle without a read, after a read of the word
//            written on the same edge (no bypass), and after an unknown address or enable; an
//            unknown write address or enable makes the whole array unknown.
// Latency  : read data 1 cycle after ren_in (clock to output 218 ps in the liberty).
// Handshake: none.
module hce_asap7_regfile_model #(
    parameter int unsigned WORDS = 64,
    parameter int unsigned BITS  = 64,
    parameter string       NAME  = "fakeregfile"
) (
    input  logic                     rclk,
    input  logic                     ren_in,
    input  logic [$clog2(WORDS)-1:0] raddr_in,
    output logic [         BITS-1:0] rdata_out,
    input  logic                     wclk,
    input  logic                     wen_in,
    input  logic [$clog2(WORDS)-1:0] waddr_in,
    input  logic [         BITS-1:0] wdata_in,
    input  logic [         BITS-1:0] wmask_in
);

  logic [BITS-1:0] mem[WORDS];

  always @(posedge wclk) begin
    if ($isunknown(wen_in) || (wen_in && $isunknown(waddr_in))) begin
      for (int unsigned i = 0; i < WORDS; i++) begin
        mem[i] <= 'x;
      end
    end else if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in !== 1'b1 || $isunknown(raddr_in)) begin
      rdata_out <= 'x;
    end else if (wen_in !== 1'b0 && waddr_in === raddr_in) begin
      $display("%m: %s read of word %0d in the cycle it is written: data unknown", NAME, raddr_in);
      rdata_out <= 'x;
    end else begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule
