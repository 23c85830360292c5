// hce_tech_ram_1p: single-port synchronous RAM, ASAP7 reference-flow version.
// Function : as the generic model (rtl/tech): one port; on req_i && we_i the word at addr_i is
//            written, on req_i && !we_i it is read. No write mask, no reset of the contents. An
//            array of at most 4,096 bits is built of flops; a larger one is tiled from the
//            platform's one-port fakeram7 macros (the size of least total macro area), Rows
//            deep by Cols wide.
// Latency  : read data on rdata_o 1 cycle after the read request; held until the next read
//            (the macro output is not defined after a write or an idle cycle, so a hold
//            register keeps the word).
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

  // Platform one-port macros: words, bits, area in um2 (from their liberty files).
  localparam int unsigned NumMacros = 9;
  localparam int unsigned MacroWords[NumMacros] = '{64, 64, 64, 64, 128, 256, 256, 256, 2048};
  localparam int unsigned MacroBits[NumMacros] = '{21, 25, 28, 256, 64, 32, 34, 256, 39};
  localparam real MacroArea[NumMacros] = '{
      56.435,
      67.185,
      75.247,
      1517.411,
      343.985,
      343.985,
      365.484,
      2751.883,
      3353.857
  };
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

  end else begin : gen_macro

    localparam int unsigned Sel = pick_macro();
    localparam int unsigned MWords = MacroWords[Sel];
    localparam int unsigned MBits = MacroBits[Sel];
    localparam int unsigned MAddrW = $clog2(MWords);
    localparam int unsigned Cols = (WIDTH + MBits - 1) / MBits;
    localparam int unsigned Rows = (DEPTH + MWords - 1) / MWords;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;

    logic [Cols*MBits-1:0] wdata_pad;
    logic [MAddrW-1:0] word;
    logic [RowW-1:0] row;
    logic [Cols*MBits-1:0] row_rdata[Rows];
    logic [RowW-1:0] rd_row_q;
    logic rd_valid_q;
    logic [WIDTH-1:0] rdata_hold_q;
    logic [WIDTH-1:0] rdata;

    assign wdata_pad = (Cols * MBits)'(wdata_i);
    assign word = MAddrW'(addr_i);
    if (Rows > 1) begin : gen_rows
      assign row = RowW'(addr_i >> MAddrW);
    end else begin : gen_one_row
      assign row = '0;
    end

    for (genvar r = 0; r < Rows; r++) begin : gen_row
      for (genvar c = 0; c < Cols; c++) begin : gen_col
        hce_asap7_ram #(
            .MACRO(Sel)
        ) u_macro (
            .clk_i  (clk_i),
            .req_i  (req_i && (row == RowW'(r))),
            .we_i   (we_i),
            .addr_i (word),
            .wdata_i(wdata_pad[c*MBits+:MBits]),
            .rdata_o(row_rdata[r][c*MBits+:MBits])
        );
      end
    end

    // The row of the last read selects the macro output in the next cycle; the word is kept in
    // the hold register afterwards, since the macro output is not defined without a read.
    always_ff @(posedge clk_i) begin
      rd_valid_q <= req_i && !we_i;
      if (req_i && !we_i) begin
        rd_row_q <= row;
      end
      if (rd_valid_q) begin
        rdata_hold_q <= rdata;
      end
    end

    assign rdata   = WIDTH'(row_rdata[rd_row_q]);
    assign rdata_o = rd_valid_q ? rdata : rdata_hold_q;

`ifndef SYNTHESIS
    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
    end
`endif

  end

endmodule
