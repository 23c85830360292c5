// hce_pad_wr: stage 2 of the padding unit: block-buffer format and write.
// Function : registers one pad word (message byte order) per cycle, from stage 1 or from a
//            restore write, and writes it in the core's buffer format in one cycle: Keccak
//            word i = rate lane i (little-endian), SHA-512 family word i = big-endian W_i,
//            SHA-224/256 one pair write (BB_PAIR_BASE + i) of the big-endian 32-bit W_2i and
//            W_2i+1 into the lane's half. A flush of the word's lane in its write cycle drops
//            the write. SHARE1: the word's share 1 (Keccak format; masked Keccak builds) is
//            registered beside it and written as the block buffer's share-1 data.
// Latency  : a word presented in cycle t is written in t+1.
// Handshake: no ready; the block buffer takes a write every cycle.
module hce_pad_wr
  import hce_pkg::*;
  import hce_core_pkg::BB_PAIR_BASE;
  import hce_pad_pkg::*;
#(
    parameter bit SHARE1 = 0  // share-1 word register (MASKED_KECCAK)
) (
    input  logic                          clk_i,          // eclk
    input  logic                          rst_ni,         // eclk reset, active low
    // Word of this cycle (stage 1 or restore)
    input  logic                          valid_i,        // a word is presented
    input  logic          [LANE_ID_W-1:0] lane_i,         // its lane
    input  hce_pad_kind_e                 kind_i,         // the lane's buffer format
    input  logic          [          4:0] widx_i,         // pad word index
    input  logic          [   WORD_W-1:0] word_i,         // pad word, message byte order
    input  logic          [   WORD_W-1:0] word1_i,        // its share 1 (SHARE1)
    // Flush of each lane
    input  logic          [    LANES-1:0] flush_i,        // drop the lane's word
    // Lane of the word in stage 2
    output logic                          busy_o,         // a word is in stage 2
    output logic          [LANE_ID_W-1:0] lane_o,         // its lane
    // Block-buffer write to the core
    output logic                          bb_wr_valid_o,
    output hce_bb_wr_t                    bb_wr_o,
    output logic          [   WORD_W-1:0] bb_wr_data1_o   // share 1 (SHARE1, else 0)
);

  logic                          s2_valid_q;
  logic          [LANE_ID_W-1:0] s2_lane_q;
  hce_pad_kind_e                 s2_kind_q;
  logic          [          4:0] s2_widx_q;
  logic          [   WORD_W-1:0] s2_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      s2_lane_q <= lane_i;
      s2_kind_q <= kind_i;
      s2_widx_q <= widx_i;
      s2_word_q <= word_i;
    end
  end

  always_comb begin
    bb_wr_o = '0;
    case (s2_kind_q)
      // Pad word k holds W_2k (bytes 0..3) and W_2k+1 (bytes 4..7): one pair write.
      KIND_SHA256: begin
        bb_wr_o.idx       = BB_PAIR_BASE | {2'b00, s2_widx_q[2:0]};
        bb_wr_o.half_mask = (s2_lane_q != '0) ? 2'b10 : 2'b01;
        bb_wr_o.data      = {bswap32(s2_word_q[63:32]), bswap32(s2_word_q[31:0])};
      end
      KIND_SHA512: begin
        bb_wr_o.idx       = s2_widx_q;
        bb_wr_o.half_mask = 2'b11;
        bb_wr_o.data      = bswap64(s2_word_q);
      end
      default: begin
        bb_wr_o.idx       = s2_widx_q;
        bb_wr_o.half_mask = 2'b11;
        bb_wr_o.data      = s2_word_q;
      end
    endcase
  end

  // Share 1 is a Keccak word (little-endian lane, like share 0's Keccak format); SHA-2 jobs are
  // never masked and carry zero.
  if (SHARE1) begin : gen_share1
    logic [WORD_W-1:0] s2_word1_q;

    always_ff @(posedge clk_i) begin
      if (valid_i) begin
        s2_word1_q <= word1_i;
      end
    end

    assign bb_wr_data1_o = s2_word1_q;
  end else begin : gen_no_share1
    logic unused_word1;

    assign unused_word1  = ^word1_i;
    assign bb_wr_data1_o = '0;
  end

  assign bb_wr_valid_o = s2_valid_q && !flush_i[s2_lane_q];
  assign busy_o        = s2_valid_q;
  assign lane_o        = s2_lane_q;

endmodule
