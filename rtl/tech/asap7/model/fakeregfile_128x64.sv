// fakeregfile_128x64: simulation model of the ASAP7 macro fakeregfile_128x64 (128 words of 64 bits, 1R1W).
// Function : pins as the macro's LEF and liberty; behaviour in hce_asap7_regfile_model.
// Latency  : read data 1 cycle after ren_in.
// Handshake: none.
module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  hce_asap7_regfile_model #(
      .WORDS(128),
      .BITS (64),
      .NAME ("fakeregfile_128x64")
  ) u_model (
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out),
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in)
  );

endmodule
