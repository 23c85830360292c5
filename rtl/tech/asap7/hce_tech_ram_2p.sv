// hce_tech_ram_2p: two-port (1R1W) synchronous RAM, ASAP7 reference-flow version.
// Function : as the generic model (rtl/tech): one write port, one read port, one clock, no
//            write mask, no reset of the contents. An array of at most 4,096 bits is built of
//            flops; a larger one is tiled from the platform's fakeregfile macros (the size of
//            least total macro area), Rows deep by Cols wide. A read of the word written in the
//            same cycle is undefined (the macro does not bypass).
// Latency  : read data on rd_data_o 1 cycle after rd_en_i; held until the next read (the
//            macro drives its output only after a read, so a hold register keeps the word).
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

  // Platform register-file macros: words, bits, area in um2 (from their liberty files).
  localparam int unsigned NumMacros = 3;
  localparam int unsigned MacroWords[NumMacros] = '{32, 64, 128};
  localparam int unsigned MacroBits[NumMacros] = '{46, 64, 64};
  localparam real MacroArea[NumMacros] = '{82.413, 229.324, 275.188};
  localparam int unsigned FlopBitsMax = 4096;

  function automatic int unsigned pick_macro();
    int unsigned best = 0;
    real best_area = 0.0;
    for (int unsigned m = 0; m < NumMacros; m++) begin
      int unsigned n = ((WIDTH + MacroBits[m] - 1) / MacroBits[m]) *
          ((DEPTH + MacroWords[m] - 1) / MacroWords[m]);
      if (m == 0 || n * MacroArea[m] < best_area) begin
        best = m;
        best_area = n * MacroArea[m];
      end
    end
    return best;
  endfunction

  // The array: the storage itself when built of flops; with macros, a simulation view of the
  // word last written at each address for white-box tests (not synthesized).
  // verilator lint_off UNUSEDSIGNAL
  logic [WIDTH-1:0] mem_q[DEPTH];  // read only by white-box tests with macros
  // verilator lint_on UNUSEDSIGNAL

  if (WIDTH * DEPTH <= FlopBitsMax) begin : gen_flops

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

  end else begin : gen_macro

    localparam int unsigned Sel = pick_macro();
    localparam int unsigned MWords = MacroWords[Sel];
    localparam int unsigned MBits = MacroBits[Sel];
    localparam int unsigned MAddrW = $clog2(MWords);
    localparam int unsigned Cols = (WIDTH + MBits - 1) / MBits;
    localparam int unsigned Rows = (DEPTH + MWords - 1) / MWords;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;

    logic [Cols*MBits-1:0] wr_data_pad;
    logic [MAddrW-1:0] wr_word, rd_word;
    logic [RowW-1:0] wr_row, rd_row;
    logic [Cols*MBits-1:0] row_rd_data[Rows];
    logic [RowW-1:0] rd_row_q;
    logic rd_valid_q;
    logic [WIDTH-1:0] rd_data_hold_q;
    logic [WIDTH-1:0] rd_data;

    assign wr_data_pad = (Cols * MBits)'(wr_data_i);
    // Addresses beyond the macro's word count (a DEPTH below MWords) use the low bits only.
    assign wr_word = MAddrW'(wr_addr_i);
    assign rd_word = MAddrW'(rd_addr_i);
    if (Rows > 1) begin : gen_rows
      assign wr_row = RowW'(wr_addr_i >> MAddrW);
      assign rd_row = RowW'(rd_addr_i >> MAddrW);
    end else begin : gen_one_row
      assign wr_row = '0;
      assign rd_row = '0;
    end

    for (genvar r = 0; r < Rows; r++) begin : gen_row
      for (genvar c = 0; c < Cols; c++) begin : gen_col
        hce_asap7_regfile #(
            .MACRO(Sel)
        ) u_macro (
            .clk_i    (clk_i),
            .wr_en_i  (wr_en_i && (wr_row == RowW'(r))),
            .wr_addr_i(wr_word),
            .wr_data_i(wr_data_pad[c*MBits+:MBits]),
            .rd_en_i  (rd_en_i && (rd_row == RowW'(r))),
            .rd_addr_i(rd_word),
            .rd_data_o(row_rd_data[r][c*MBits+:MBits])
        );
      end
    end

    // The row of the last read selects the macro output in the next cycle; the word is kept in
    // the hold register afterwards, since the macro output is not defined without a read.
    always_ff @(posedge clk_i) begin
      rd_valid_q <= rd_en_i;
      if (rd_en_i) begin
        rd_row_q <= rd_row;
      end
      if (rd_valid_q) begin
        rd_data_hold_q <= rd_data;
      end
    end

    assign rd_data   = WIDTH'(row_rd_data[rd_row_q]);
    assign rd_data_o = rd_valid_q ? rd_data : rd_data_hold_q;

`ifndef SYNTHESIS
    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        mem_q[wr_addr_i] <= wr_data_i;
      end
    end
`endif

  end

endmodule
