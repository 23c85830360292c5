// hce_pad_fin: padding word of one lane at its current word index (combinational).
// Function : the message bytes left in the packer followed by the pad bytes. Merkle-Damgard
//            (FIPS 180-4, section 5.1): 0x80, zeros, and the bit length big-endian in the
//            block's last 8 (SHA-224/256) or 16 bytes (SHA-384/512 family) when the 0x80 byte
//            was placed before them in this block, else this block ends in zeros and the next
//            holds the length. Sponge (FIPS 202, section 5.1; SP 800-185, section 3.3): the
//            domain suffix byte, zeros, and 0x80 ORed into the rate's last byte.
// Latency  : combinational; the lane registers the word's effects.
// Handshake: none.
module hce_pad_fin
  import hce_pkg::*;
  import hce_pad_pkg::*;
(
    // Lane state
    input  hce_pad_kind_e                kind_i,     // buffer format of the job
    input  logic          [        55:0] hold_i,     // packer bytes, byte 0 in bits 7:0
    input  logic          [         2:0] hold_n_i,   // their number
    input  logic                         started_i,  // the 0x80 or suffix byte is placed
    input  logic                         len_ok_i,   // SHA-2: the length goes in this block
    input  logic          [         4:0] widx_i,     // pad word index in the block
    input  logic                         blk_end_i,  // widx_i is the block's last word
    input  logic          [         7:0] suffix_i,   // Keccak domain suffix
    input  logic          [2*WORD_W-4:0] cnt_i,      // byte count (it fits 128 bits in bits)
    // Padding word
    output logic          [  WORD_W-1:0] word_o,     // message byte order
    output logic                         final_o,    // the job's last word
    output logic                         len_fits_o  // after a 0x80 here: length fits
);

  localparam logic [4:0] SHA512_LEN_HI_IDX = 5'd14;  // first length word, SHA-512 family
  localparam logic [4:0] SHA256_LEN_IDX = 5'd7;  // the length word, SHA-224/256

  logic [2*WORD_W-1:0] len_bits;

  assign len_bits = {cnt_i, 3'b000};

  // After a 0x80 byte at the current index the length still fits in this block, or the block
  // ends here and the next one holds it.
  assign len_fits_o = blk_end_i ||
      (widx_i < ((kind_i == KIND_SHA512) ? SHA512_LEN_HI_IDX : SHA256_LEN_IDX));

  always_comb begin
    word_o  = {8'd0, hold_i};
    final_o = 1'b0;
    if (kind_i == KIND_KECCAK) begin
      if (!started_i) begin
        word_o = word_o | byte_at(suffix_i, hold_n_i);
      end
      if (blk_end_i) begin
        word_o[WORD_W-1] = 1'b1;
        final_o = 1'b1;
      end
    end else if (!started_i) begin
      word_o = word_o | byte_at(8'h80, hold_n_i);
    end else if (len_ok_i && (kind_i == KIND_SHA512) && (widx_i == SHA512_LEN_HI_IDX)) begin
      word_o = bswap64(len_bits[2*WORD_W-1:WORD_W]);
    end else if (len_ok_i && blk_end_i) begin
      word_o  = bswap64(len_bits[WORD_W-1:0]);
      final_o = 1'b1;
    end
  end

endmodule
