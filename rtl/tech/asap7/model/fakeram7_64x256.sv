// fakeram7_64x256: simulation model of the ASAP7 macro fakeram7_64x256 (64 words of 256 bits, one port).
// Function : pins as the macro's LEF and liberty; behaviour in hce_asap7_ram_model.
// Latency  : read data 1 cycle after a read.
// Handshake: none.
module fakeram7_64x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  5:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  hce_asap7_ram_model #(
      .WORDS(64),
      .BITS (256)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule
