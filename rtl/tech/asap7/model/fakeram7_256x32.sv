// fakeram7_256x32: simulation model of the ASAP7 macro fakeram7_256x32 (256 words of 32 bits, one port).
// Function : pins as the macro's LEF and liberty; behaviour in hce_asap7_ram_model.
// Latency  : read data 1 cycle after a read.
// Handshake: none.
module fakeram7_256x32 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);

  hce_asap7_ram_model #(
      .WORDS(256),
      .BITS (32)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule
