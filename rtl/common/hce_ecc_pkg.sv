// hce_ecc_pkg: Hsiao SECDED code construction shared by the encoder, decoder and RAM wrappers.
// Function : code sizes and the parity-check matrix of the Hsiao odd-weight-column code.
//            For k data bits the code has r check bits, r the smallest value with
//            2^(r-1) >= k + r (the number of odd-weight columns of weight >= 3 is then at
//            least k). Data column i is the i-th r-bit value in the order (weight, value)
//            over the odd weights 3, 5, 7, ...; check bit j has the unit column e_j.
//            Code word layout: data in bits [k-1:0], check bit j in bit k + j.
//            Sizes: 32 -> 39, 39 -> 46, 64 -> 72, 128 -> 137.
// Latency  : none (elaboration-time functions only).
// Handshake: none.
package hce_ecc_pkg;

  // Largest check-bit count the functions support (k up to 502 data bits).
  localparam int unsigned SECDED_MAX_CHECK_W = 10;

  localparam int unsigned SECDED_MAX_DATA_W = (1 << (SECDED_MAX_CHECK_W - 1)) - SECDED_MAX_CHECK_W;

  typedef logic [SECDED_MAX_CHECK_W-1:0] secded_col_t;
  typedef secded_col_t [SECDED_MAX_DATA_W-1:0] secded_cols_t;

  // Number of check bits for data_w data bits.
  function automatic int unsigned secded_check_w(int unsigned data_w);
    int unsigned check_w;
    check_w = 2;
    while ((1 << (check_w - 1)) < (data_w + check_w)) begin
      check_w++;
    end
    return check_w;
  endfunction

  // Code-word width for data_w data bits.
  function automatic int unsigned secded_code_w(int unsigned data_w);
    return data_w + secded_check_w(data_w);
  endfunction

  // Parity-check columns of all data bits for a code with check_w check bits: entry i is the
  // column of data bit i. Entries past the last odd-weight value are zero (unused).
  function automatic secded_cols_t secded_data_cols(int unsigned check_w);
    int unsigned  found;
    secded_cols_t cols;
    found = 0;
    cols  = '0;
    for (int unsigned weight = 3; weight <= check_w; weight += 2) begin
      for (int unsigned value = 0; value < (1 << check_w); value++) begin
        if ($countones(secded_col_t'(value)) == weight && found < SECDED_MAX_DATA_W) begin
          cols[found] = secded_col_t'(value);
          found++;
        end
      end
    end
    return cols;
  endfunction

  // Row check_row of the data part of the parity-check matrix: bit i is set when data bit i
  // enters check bit check_row. Bits at and above data_w are zero.
  function automatic logic [SECDED_MAX_DATA_W-1:0] secded_row_mask(int unsigned data_w,
                                                                   int unsigned check_row);
    secded_cols_t cols;
    logic [SECDED_MAX_DATA_W-1:0] mask;
    cols = secded_data_cols(secded_check_w(data_w));
    mask = '0;
    for (int unsigned i = 0; i < data_w; i++) begin
      for (int unsigned b = 0; b < SECDED_MAX_CHECK_W; b++) begin
        if (b == check_row) begin
          mask[i] = cols[i][b];
        end
      end
    end
    return mask;
  endfunction

endpackage
