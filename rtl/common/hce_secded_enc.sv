// hce_secded_enc: Hsiao SECDED encoder.
// Function : code_o = {check, data_i}; check bit j is the parity of the data bits whose
//            parity-check column has bit j set (hce_ecc_pkg). Any DATA_W from 1 to
//            hce_ecc_pkg::SECDED_MAX_DATA_W; CODE_W = hce_ecc_pkg::secded_code_w(DATA_W).
// Latency  : combinational (one XOR tree per check bit).
// Handshake: none.
module hce_secded_enc #(
    parameter  int unsigned DATA_W  = 64,
    localparam int unsigned CHECK_W = hce_ecc_pkg::secded_check_w(DATA_W),
    localparam int unsigned CODE_W  = DATA_W + CHECK_W
) (
    input  logic [DATA_W-1:0] data_i,  // data word
    output logic [CODE_W-1:0] code_o   // code word: check bits above the data bits
);

  if (DATA_W < 1 || DATA_W > hce_ecc_pkg::SECDED_MAX_DATA_W) begin : gen_err_data_w
    $error("hce_secded_enc: DATA_W out of range");
  end

  assign code_o[DATA_W-1:0] = data_i;

  for (genvar j = 0; j < CHECK_W; j++) begin : gen_check
    localparam logic [DATA_W-1:0] ROW_MASK = DATA_W'(hce_ecc_pkg::secded_row_mask(DATA_W, j));
    assign code_o[DATA_W+j] = ^(data_i & ROW_MASK);
  end

endmodule
