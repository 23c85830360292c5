// hce_asap7_regfile: one ASAP7 fakeregfile macro (1R1W), chosen by index.
// Function : instantiates fakeregfile_<words>x<bits> of the platform, MACRO indexing
//            {32x46, 64x64, 128x64}; both macro clocks are clk_i, the write mask
//            is all ones. Used by the ASAP7 hce_tech_ram_2p only.
// Latency  : read data 1 cycle after rd_en_i, defined only in that cycle.
// Handshake: none.
module hce_asap7_regfile #(
    parameter int unsigned MACRO = 0,
    localparam int unsigned NumMacros = 3,
    localparam int unsigned Words[NumMacros] = '{32, 64, 128},
    localparam int unsigned Bits[NumMacros] = '{46, 64, 64},
    localparam int unsigned AddrW = $clog2(Words[MACRO]),
    localparam int unsigned DataW = Bits[MACRO]
) (
    input  logic             clk_i,      // clock
    input  logic             wr_en_i,    // write enable
    input  logic [AddrW-1:0] wr_addr_i,  // write address
    input  logic [DataW-1:0] wr_data_i,  // write data
    input  logic             rd_en_i,    // read enable
    input  logic [AddrW-1:0] rd_addr_i,  // read address
    output logic [DataW-1:0] rd_data_o   // read data, 1 cycle after rd_en_i
);

  if (MACRO >= NumMacros) begin : gen_err_macro
    $error("hce_asap7_regfile: MACRO out of range");
  end

  case (MACRO)
    0: begin : gen_32x46
      fakeregfile_32x46 u_macro (
          .rclk     (clk_i),
          .ren_in   (rd_en_i),
          .raddr_in (rd_addr_i),
          .rdata_out(rd_data_o),
          .wclk     (clk_i),
          .wen_in   (wr_en_i),
          .waddr_in (wr_addr_i),
          .wdata_in (wr_data_i),
          .wmask_in ({46{1'b1}})
      );
    end
    1: begin : gen_64x64
      fakeregfile_64x64 u_macro (
          .rclk     (clk_i),
          .ren_in   (rd_en_i),
          .raddr_in (rd_addr_i),
          .rdata_out(rd_data_o),
          .wclk     (clk_i),
          .wen_in   (wr_en_i),
          .waddr_in (wr_addr_i),
          .wdata_in (wr_data_i),
          .wmask_in ({64{1'b1}})
      );
    end
    2: begin : gen_128x64
      fakeregfile_128x64 u_macro (
          .rclk     (clk_i),
          .ren_in   (rd_en_i),
          .raddr_in (rd_addr_i),
          .rdata_out(rd_data_o),
          .wclk     (clk_i),
          .wen_in   (wr_en_i),
          .waddr_in (wr_addr_i),
          .wdata_in (wr_data_i),
          .wmask_in ({64{1'b1}})
      );
    end
    default:
    begin : gen_none
      assign rd_data_o = '0;
    end
  endcase

endmodule
