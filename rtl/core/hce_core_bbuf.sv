// hce_core_bbuf: block buffer of the unified core, 21 x 64 bits (the SHAKE128 rate).
// Function : the padding unit writes one 64-bit word per cycle (word index, half mask), or
//            at a pair index (BB_PAIR_BASE + k) the two 32-bit words 2k and 2k+1 of one half;
//            the core captures all words in the cycle it starts a block (SHA-2 takes W0..W15,
//            Keccak absorbs the rate lanes). A write in the capture cycle lands after the
//            capture, so the padding unit may start the next block as soon as bb_taken_o
//            pulses. CORE_CLEAR zeroes the halves in its lane mask and wins over a write into
//            them in the same cycle; a write into the other half lands.
// Latency  : a word written in cycle t is visible from cycle t+1.
// Handshake: bb_wr_valid_i has no ready; writes to indexes 21..23 are ignored.
module hce_core_bbuf
  import hce_pkg::*;
  import hce_core_pkg::*;
(
    input  logic                                   clk_i,         // eclk
    input  logic                                   wr_valid_i,    // write one word
    input  hce_bb_wr_t                             wr_i,          // index, half mask, data
    input  logic       [    LANES-1:0]             clear_half_i,  // zero these halves
    output logic       [BLK_WORDS-1:0][WORD_W-1:0] words_o        // buffer contents
);

  logic [BLK_WORDS-1:0][WORD_W-1:0] words_q;
  logic [BLK_WORDS-1:0][ LANES-1:0] words_we;
  logic [BLK_WORDS-1:0][WORD_W-1:0] words_d;
  logic                             wr_pair;
  logic [BLK_WORDS-1:0]             word_hit;

  // Word select: one word, or both words of a schedule pair (the pair index drops bit 0).
  assign wr_pair = (wr_i.idx[4:3] == BB_PAIR_BASE[4:3]);

  always_comb begin
    for (int unsigned i = 0; i < BLK_WORDS; i++) begin
      word_hit[i] = wr_pair ? ((i < SCHED_WORDS) && (wr_i.idx[2:0] == 3'(i >> 1))) :
          (wr_i.idx == 5'(i));
    end
  end

  // A pair write puts data bits 31:0 into the even word and bits 63:32 into the odd word, in
  // whichever half the mask names; a single-word write keeps each half in place.
  always_comb begin
    for (int unsigned i = 0; i < BLK_WORDS; i++) begin
      for (int unsigned l = 0; l < LANES; l++) begin
        words_we[i][l] = wr_valid_i && word_hit[i] && wr_i.half_mask[l];
        words_d[i][l*HALF_W+:HALF_W] = wr_pair ? wr_i.data[(i & 1)*HALF_W+:HALF_W] :
            wr_i.data[l*HALF_W+:HALF_W];
        if (clear_half_i[l]) begin
          words_we[i][l] = 1'b1;
          words_d[i][l*HALF_W+:HALF_W] = '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < BLK_WORDS; i++) begin
      for (int unsigned l = 0; l < LANES; l++) begin
        if (words_we[i][l]) begin
          words_q[i][l*HALF_W+:HALF_W] <= words_d[i][l*HALF_W+:HALF_W];
        end
      end
    end
  end

  assign words_o = words_q;

endmodule
