// hce_asap7_ram: one ASAP7 fakeram7 macro (one port, no write mask), chosen by index.
// Function : instantiates fakeram7_<words>x<bits> of the platform, MACRO indexing
//            {64x21, 64x25, 64x28, 64x256, 128x64, 256x32, 256x34, 256x256, 2048x39}.
//            Used by the ASAP7 hce_tech_ram_1p only.
// Latency  : read data 1 cycle after a read request, defined only in that cycle.
// Handshake: none.
module hce_asap7_ram #(
    parameter int unsigned MACRO = 0,
    localparam int unsigned NumMacros = 9,
    localparam int unsigned Words[NumMacros] = '{64, 64, 64, 64, 128, 256, 256, 256, 2048},
    localparam int unsigned Bits[NumMacros] = '{21, 25, 28, 256, 64, 32, 34, 256, 39},
    localparam int unsigned AddrW = $clog2(Words[MACRO]),
    localparam int unsigned DataW = Bits[MACRO]
) (
    input  logic             clk_i,    // clock
    input  logic             req_i,    // access request
    input  logic             we_i,     // 1: write, 0: read
    input  logic [AddrW-1:0] addr_i,   // word address
    input  logic [DataW-1:0] wdata_i,  // write data
    output logic [DataW-1:0] rdata_o   // read data, 1 cycle after a read request
);

  if (MACRO >= NumMacros) begin : gen_err_macro
    $error("hce_asap7_ram: MACRO out of range");
  end

  case (MACRO)
    0: begin : gen_64x21
      fakeram7_64x21 u_macro (
          .clk    (clk_i),
          .ce_in  (req_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    1: begin : gen_64x25
      fakeram7_64x25 u_macro (
          .clk    (clk_i),
          .ce_in  (req_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    2: begin : gen_64x28
      fakeram7_64x28 u_macro (
          .clk    (clk_i),
          .ce_in  (req_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    3: begin : gen_64x256
      fakeram7_64x256 u_macro (
          .clk    (clk_i),
          .ce_in  (req_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    4: begin : gen_128x64
      fakeram7_128x64 u_macro (
          .clk    (clk_i),
          .ce_in  (req_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    5: begin : gen_256x32
      fakeram7_256x32 u_macro (
          .clk    (clk_i),
          .ce_in  (req_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    6: begin : gen_256x34
      fakeram7_256x34 u_macro (
          .clk    (clk_i),
          .ce_in  (req_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    7: begin : gen_256x256
      fakeram7_256x256 u_macro (
          .clk    (clk_i),
          .ce_in  (req_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    8: begin : gen_2048x39
      fakeram7_2048x39 u_macro (
          .clk    (clk_i),
          .ce_in  (req_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    default:
    begin : gen_none
      assign rdata_o = '0;
    end
  endcase

endmodule
