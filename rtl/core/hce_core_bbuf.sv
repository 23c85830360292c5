// hce_core_bbuf: block buffer of the unified core, 21 x 64 bits (the SHAKE128 rate).
// Function : the padding unit writes one 64-bit word per cycle (word index, half mask), or
//            at a pair index (BB_PAIR_BASE + k) the two 32-bit words 2k and 2k+1 of one half;
//            the core captures all words in the cycle it starts a block (SHA-2 takes W0..W15,
//            Keccak absorbs the rate lanes). A write in the capture cycle lands after the
//            capture, so the padding unit may start the next block as soon as bb_taken_o
//            pulses. CORE_CLEAR zeroes the halves in its lane mask and wins over a write into
//            them in the same cycle; a write into the other half lands. A SHA-224/256 patch
//            (patch_we_i[l], the lane's CORE_INIT with mid) rewrites bytes of half l of
//            W0..W15 from the lane's H and the counter windows of patch_i[l] (direct chain
//            feedback); the padding unit writes no word of that half meanwhile.
// Latency  : a word written in cycle t is visible from cycle t+1.
// Handshake: bb_wr_valid_i has no ready; writes to indexes 21..23 are ignored.
module hce_core_bbuf
  import hce_pkg::*;
  import hce_core_pkg::*;
(
    input  logic                                      clk_i,         // eclk
    input  logic                                      wr_valid_i,    // write one word
    input  hce_bb_wr_t                                wr_i,          // index, half mask, data
    input  logic          [    LANES-1:0]             clear_half_i,  // zero these halves
    input  logic          [    LANES-1:0]             patch_we_i,    // patch these halves
    input  hce_bb_patch_t [    LANES-1:0]             patch_i,       // ... masks, counters
    input  logic          [  H_WORDS-1:0][WORD_W-1:0] h_i,           // H0..H7 (digest)
    output logic          [BLK_WORDS-1:0][WORD_W-1:0] words_o        // buffer contents
);

  localparam int unsigned HBYTES = HALF_W / 8;  // bytes per 32-bit schedule word
  localparam int unsigned MSG_BYTES = SCHED_WORDS * HBYTES;  // 64: one SHA-256 block
  localparam int unsigned DIG_W = H_WORDS * HALF_W;  // 256: one lane's digest
  // A SHA-224/256 CHAIN template with its padding in one block has at most 64 - 9 bytes, and
  // the decode keeps the feedback and the counters inside it: bytes from 55 on (the padding
  // and the length) are never patched.
  localparam int unsigned PATCH_BYTES = MSG_BYTES - 9;

  logic [BLK_WORDS-1:0][   WORD_W-1:0]      words_q;
  logic [BLK_WORDS-1:0][    LANES-1:0]      words_we;
  logic [BLK_WORDS-1:0][   WORD_W-1:0]      words_d;
  logic                                     wr_pair;
  logic [BLK_WORDS-1:0]                     word_hit;
  // Patch: per lane, per message byte, the new value and its enable
  logic [    LANES-1:0][  2*DIG_W-1:0]      pt_img;  // message byte p in bits 511-8p -: 8
  logic [    LANES-1:0][MSG_BYTES-1:0][7:0] pt_byte;
  logic [    LANES-1:0][MSG_BYTES-1:0]      pt_be;

  if ((SCHED_WORDS * HBYTES != 64) || (H_WORDS * HBYTES != 32)) begin : gen_err_patch
    $error("hce_core_bbuf: the patch assumes a 64-byte block and a 32-byte digest per lane");
  end

  // Word select: one word, or both words of a schedule pair (the pair index drops bit 0).
  assign wr_pair = (wr_i.idx[4:3] == BB_PAIR_BASE[4:3]);

  always_comb begin
    for (int unsigned i = 0; i < BLK_WORDS; i++) begin
      word_hit[i] = wr_pair ? ((i < SCHED_WORDS) && (wr_i.idx[2:0] == 3'(i >> 1))) :
          (wr_i.idx == 5'(i));
    end
  end

  // Patch image of each lane: its digest H0..H7 (big-endian, H0 first) placed at byte fb_off
  // of the 64-byte block by one byte shift (H is registered; the shift, the byte select and
  // the merge are one stage into the buffer flops), then the two counter windows over it. A
  // window covers schedule words ctr_word and ctr_word + 1: one compare per word and window.
  always_comb begin
    logic [DIG_W-1:0] dig;
    logic [1:0][SCHED_WORDS-1:0] w_lo;  // word k is the window's first word
    logic [1:0][SCHED_WORDS-1:0] w_hi;  // word k is the window's second word
    logic [3:0] k;
    logic [1:0] b;
    for (int unsigned l = 0; l < LANES; l++) begin
      for (int unsigned i = 0; i < H_WORDS; i++) begin
        dig[DIG_W-1-HALF_W*i-:HALF_W] = h_i[i][l*HALF_W+:HALF_W];
      end
      pt_img[l] = {dig, {DIG_W{1'b0}}} >> {patch_i[l].fb_off, 3'b000};
      for (int unsigned c = 0; c < 2; c++) begin
        for (int unsigned w = 0; w < SCHED_WORDS; w++) begin
          w_lo[c][w] = patch_i[l].ctr_en[c] && (patch_i[l].ctr_word[c] == 4'(w));
          w_hi[c][w] = patch_i[l].ctr_en[c] && (w > 0) && (patch_i[l].ctr_word[c] == 4'(w - 1));
        end
      end
      for (int unsigned p = 0; p < MSG_BYTES; p++) begin
        k = 4'(p / HBYTES);
        b = 2'(p % HBYTES);
        pt_byte[l][p] = pt_img[l][2*DIG_W-1-8*p-:8];
        pt_be[l][p] = patch_i[l].fb_be[p];
        for (int unsigned c = 0; c < 2; c++) begin
          if (w_lo[c][k] && patch_i[l].ctr_be[c][{1'b0, b}]) begin
            pt_byte[l][p] = patch_i[l].ctr_win[c][{1'b0, b}];
            pt_be[l][p]   = 1'b1;
          end
          if (w_hi[c][k] && patch_i[l].ctr_be[c][{1'b1, b}]) begin
            pt_byte[l][p] = patch_i[l].ctr_win[c][{1'b1, b}];
            pt_be[l][p]   = 1'b1;
          end
        end
      end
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

  // Byte-enabled flops: a write or clear takes the whole half; a patch only its bytes (the
  // clear wins; a patch and a padding write never meet in one half).
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < BLK_WORDS; i++) begin
      for (int unsigned l = 0; l < LANES; l++) begin
        for (int unsigned b = 0; b < HBYTES; b++) begin
          if (words_we[i][l]) begin
            words_q[i][l*HALF_W+8*b+:8] <= words_d[i][l*HALF_W+8*b+:8];
          end else if ((i * HBYTES + HBYTES - 1 - b < PATCH_BYTES) && patch_we_i[l] &&
                       pt_be[l][(i*HBYTES+HBYTES-1-b)%MSG_BYTES]) begin
            words_q[i][l*HALF_W+8*b+:8] <= pt_byte[l][(i*HBYTES+HBYTES-1-b)%MSG_BYTES];
          end
        end
      end
    end
  end

  assign words_o = words_q;

endmodule
