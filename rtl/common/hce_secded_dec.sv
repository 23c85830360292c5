// hce_secded_dec: Hsiao SECDED decoder with single-bit correction.
// Function : syndrome = received check bits ^ check bits recomputed from the received data.
//            Zero: no error. Equal to the column of data bit i: data bit i is inverted and
//            corr_o is set. One-hot: a check bit is in error, the data is good, corr_o is set.
//            Any other value (even weight: two bit errors; odd weight not a column: three or
//            more): uncorr_o is set and data_o is the received data, not to be used.
// Latency  : combinational (syndrome XOR tree, column compare, correction); callers register
//            data_o and the flags before use.
// Handshake: none.
module hce_secded_dec #(
    parameter  int unsigned DATA_W  = 64,
    localparam int unsigned CHECK_W = hce_ecc_pkg::secded_check_w(DATA_W),
    localparam int unsigned CODE_W  = DATA_W + CHECK_W
) (
    input  logic [CODE_W-1:0] code_i,   // received code word
    output logic [DATA_W-1:0] data_o,   // corrected data
    output logic              corr_o,   // single-bit error corrected
    output logic              uncorr_o  // uncorrectable error detected
);

  localparam hce_ecc_pkg::secded_cols_t COLS = hce_ecc_pkg::secded_data_cols(CHECK_W);

  if (DATA_W < 1 || DATA_W > hce_ecc_pkg::SECDED_MAX_DATA_W) begin : gen_err_data_w
    $error("hce_secded_dec: DATA_W out of range");
  end

  logic [CHECK_W-1:0] syndrome;
  logic [ DATA_W-1:0] data_flip;
  logic               data_err;
  logic               check_err;

  for (genvar j = 0; j < CHECK_W; j++) begin : gen_syndrome
    localparam logic [DATA_W-1:0] ROW_MASK = DATA_W'(hce_ecc_pkg::secded_row_mask(DATA_W, j));
    assign syndrome[j] = code_i[DATA_W+j] ^ (^(code_i[DATA_W-1:0] & ROW_MASK));
  end

  for (genvar i = 0; i < DATA_W; i++) begin : gen_flip
    assign data_flip[i] = (syndrome == COLS[i][CHECK_W-1:0]);
  end

  assign data_err = |data_flip;
  assign check_err = (syndrome != '0) && ((syndrome & (syndrome - 1'b1)) == '0);
  assign data_o = code_i[DATA_W-1:0] ^ data_flip;
  assign corr_o = data_err | check_err;
  assign uncorr_o = (|syndrome) & ~corr_o;

endmodule
