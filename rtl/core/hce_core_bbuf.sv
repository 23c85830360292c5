// hce_core_bbuf: block buffer of the unified core, 21 x 64 bits (the SHAKE128 rate).
// Function : the padding unit writes one 64-bit word per cycle (word index, half mask), or
//            at a pair index (BB_PAIR_BASE + k) the two 32-bit words 2k and 2k+1 of one half;
//            the core captures all words in the cycle it starts a block (SHA-2 takes W0..W15,
//            Keccak absorbs the rate lanes). A write in the capture cycle lands after the
//            capture, so the padding unit may start the next block as soon as bb_taken_o
//            pulses. CORE_CLEAR zeroes the halves in its lane mask and wins over a write into
//            them in the same cycle; a write into the other half lands. A chain patch
//            (patch_we_i[l], the lane's CORE_INIT while its patch is enabled) rewrites message
//            bytes of the lane's block from the step output (H, or Keccak state lanes 0..7)
//            and the counter windows of patch_i[l]: SHA-224/256 half l of W0..W15, SHA-384/512
//            W0..W15 and Keccak the rate words from lane 0's patch (direct chain feedback);
//            the padding unit writes no word of that block meanwhile.
// Latency  : a word written in cycle t is visible from cycle t+1.
// Handshake: bb_wr_valid_i has no ready; writes to indexes 21..23 are ignored.
module hce_core_bbuf
  import hce_pkg::*;
  import hce_core_pkg::*;
(
    input  logic                                       clk_i,         // eclk
    input  logic                                       wr_valid_i,    // write one word
    input  hce_bb_wr_t                                 wr_i,          // index, half mask, data
    input  logic           [    LANES-1:0]             clear_half_i,  // zero these halves
    input  logic           [    LANES-1:0]             patch_we_i,    // patch these lanes
    input  hce_core_mode_e                             patch_mode_i,  // ... the CORE_INIT's mode
    input  hce_bb_patch_t  [    LANES-1:0]             patch_i,       // ... masks, counters
    input  logic           [  H_WORDS-1:0][WORD_W-1:0] h_i,           // H0..H7 (digest)
    input  logic           [  H_WORDS-1:0][WORD_W-1:0] kec_i,         // Keccak state lanes 0..7
    output logic           [BLK_WORDS-1:0][WORD_W-1:0] words_o        // buffer contents
);

  localparam int unsigned HBYTES = HALF_W / 8;  // bytes per 32-bit schedule word
  localparam int unsigned MSG_BYTES = SCHED_WORDS * HBYTES;  // 64: one SHA-256 block
  localparam int unsigned SRC_BYTES = H_WORDS * WORD_BYTES;  // 64: the longest feedback
  localparam int unsigned DIG_BYTES = H_WORDS * HBYTES;  // 32: one SHA-224/256 lane's digest
  localparam int unsigned UNITS = BB_BYTES / HBYTES;  // 42 four-byte counter-window units
  localparam int unsigned HALVES = 2 * BLK_WORDS;  // 42 buffer halves, half h of word h / 2
  localparam int unsigned ROT0_W = $clog2(SRC_BYTES);  // 6: lane 0's rotate amount
  localparam int unsigned ROT1_W = $clog2(DIG_BYTES);  // 5: lane 1's rotate amount
  // A CHAIN template with its padding is one block: at most 64 - 9 bytes (SHA-224/256),
  // 128 - 17 (SHA-384/512) or rate - 1 (Keccak), and the decode keeps the feedback and the
  // counters inside it: bytes from there on (the padding and the length) are never patched.
  localparam int unsigned LIM_256 = MSG_BYTES - 9;
  localparam int unsigned LIM_512 = 2 * MSG_BYTES - 17;
  localparam int unsigned LIM_KEC = BB_BYTES - 1;

  logic [BLK_WORDS-1:0][WORD_W-1:0] words_q;
  logic [BLK_WORDS-1:0][LANES-1:0] words_we;
  logic [BLK_WORDS-1:0][WORD_W-1:0] words_d;
  logic wr_pair;
  logic [BLK_WORDS-1:0] word_hit;
  // Patch: the rotated step outputs, the counter windows by buffer half, the merged bytes
  logic mode_kec;
  logic mode_512;
  logic mode_256;
  logic [SRC_BYTES-1:0][7:0] src0;  // lane 0's step output, byte j in [j]
  logic [DIG_BYTES-1:0][7:0] src1;  // lane 1's digest
  logic [SRC_BYTES-1:0][7:0] rot0;  // src0 rotated by fb_off mod 64
  logic [DIG_BYTES-1:0][7:0] rot1;  // src1 rotated by fb_off mod 32
  logic [SRC_BYTES-1:0][7:0] rot0_w;  // rot0 in 64-bit-mode word byte order
  logic [LANES-1:0][1:0][UNITS-1:0] unit_lo;  // unit k is window c's first unit
  logic [LANES-1:0][1:0][1:0][HBYTES-1:0][7:0] win;  // [lane][c][hi] bytes, half order
  logic [LANES-1:0][1:0][1:0][HBYTES-1:0] win_be;
  logic [HALVES-1:0][1:0][1:0] half_hit;  // [h][c][hi]: window half c.hi is half h
  logic [BLK_WORDS-1:0][WORD_BYTES-1:0] pt_we;  // flop byte takes the patch
  logic [BLK_WORDS-1:0][WORD_W-1:0] pt_d;

  if ((SCHED_WORDS * HBYTES != 64) || (H_WORDS * HBYTES != 32) ||
      (BB_BYTES != UNITS * HBYTES) || (UNITS > (1 << BB_UNIT_W)) ||
      (SRC_BYTES != (1 << ROT0_W)) || (DIG_BYTES != (1 << ROT1_W))) begin : gen_err_patch
    $error("hce_core_bbuf: the patch assumes 64-byte SHA-2 words of 4-byte units in the buffer");
  end

  // Word select: one word, or both words of a schedule pair (the pair index drops bit 0).
  assign wr_pair = (wr_i.idx[4:3] == BB_PAIR_BASE[4:3]);

  always_comb begin
    for (int unsigned i = 0; i < BLK_WORDS; i++) begin
      word_hit[i] = wr_pair ? ((i < SCHED_WORDS) && (wr_i.idx[2:0] == 3'(i >> 1))) :
          (wr_i.idx == 5'(i));
    end
  end

  // Mode of the CORE_INIT (an unused encoding patches as SHA-224/256).
  assign mode_kec = (patch_mode_i == MODE_KECCAK);
  assign mode_512 = (patch_mode_i == MODE_SHA512);
  assign mode_256 = !mode_kec && !mode_512;

  // Step output in message order. Lane 0: SHA-224/256 its half of H0..H7, SHA-384/512 H0..H7
  // (big-endian, H0 first), Keccak state lanes 0..7 (little-endian, lane 0 first); lane 1:
  // its half of H0..H7. H and the state are registered; the select, the rotate, the counter
  // windows and the placement are one stage into the buffer flops.
  always_comb begin
    for (int unsigned j = 0; j < SRC_BYTES; j++) begin
      if (mode_512) begin
        src0[j] = h_i[j/WORD_BYTES][WORD_W-1-8*(j%WORD_BYTES)-:8];
      end else if (mode_kec) begin
        src0[j] = kec_i[j/WORD_BYTES][8*(j%WORD_BYTES)+:8];
      end else begin
        src0[j] = (j < DIG_BYTES) ? h_i[j/HBYTES][HALF_W-1-8*(j%HBYTES)-:8] : 8'h00;
      end
    end
    for (int unsigned j = 0; j < DIG_BYTES; j++) begin
      src1[j] = h_i[j/HBYTES][WORD_W-1-8*(j%HBYTES)-:8];
    end
  end

  // Feedback by rotation: output byte p - fb_off goes to message byte p. The feedback window
  // [fb_off, fb_off + fb_len) is at most 64 bytes long (32 for SHA-224/256: the decode keeps
  // fb_len within the digest), so message byte p is rotated byte p mod 64 (lane 1: mod 32);
  // fb_be must lie inside the window (hce_core_chk). A rotate of the 64-byte output costs a
  // sixth of a shift across the 168-byte buffer.
  always_comb begin
    logic [SRC_BYTES-1:0][7:0] r0;
    logic [DIG_BYTES-1:0][7:0] r1;
    r0 = src0;
    for (int unsigned s = 0; s < ROT0_W; s++) begin
      logic [SRC_BYTES-1:0][7:0] t0;
      for (int unsigned x = 0; x < SRC_BYTES; x++) begin
        t0[x] = patch_i[0].fb_off[s] ? r0[(x+SRC_BYTES-(1<<s))%SRC_BYTES] : r0[x];
      end
      r0 = t0;
    end
    r1 = src1;
    for (int unsigned s = 0; s < ROT1_W; s++) begin
      logic [DIG_BYTES-1:0][7:0] t1;
      for (int unsigned x = 0; x < DIG_BYTES; x++) begin
        t1[x] = patch_i[1].fb_off[s] ? r1[(x+DIG_BYTES-(1<<s))%DIG_BYTES] : r1[x];
      end
      r1 = t1;
    end
    rot0 = r0;
    rot1 = r1;
  end

  // In the 64-bit modes buffer byte b of word i is message byte 8i + b (Keccak) or 8i + 7 - b
  // (SHA-384/512): both read rot0 at (8i + b) mod 64, the latter with the byte order of each
  // word reversed once here.
  always_comb begin
    for (int unsigned x = 0; x < SRC_BYTES; x++) begin
      rot0_w[x] = mode_512 ? rot0[x^7] : rot0[x];
    end
  end

  // Counter windows. Window c of a lane covers its units ctr_word and ctr_word + 1; a unit is
  // one buffer half in every mode (Keccak unit k is half k, SHA-384/512 half k xor 1,
  // SHA-224/256 lane l's unit k half 2k + l), with its bytes reversed in the SHA-2 modes. The
  // unit decode is one compare per unit and window; the bytes are selected per half.
  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      for (int unsigned c = 0; c < 2; c++) begin
        for (int unsigned u = 0; u < UNITS; u++) begin
          unit_lo[l][c][u] = patch_i[l].ctr_en[c] && (patch_i[l].ctr_word[c] == BB_UNIT_W'(u));
        end
        for (int unsigned hi = 0; hi < 2; hi++) begin
          for (int unsigned s = 0; s < HBYTES; s++) begin
            win[l][c][hi][s] = mode_kec ? patch_i[l].ctr_win[c][4*hi+s] :
                patch_i[l].ctr_win[c][4*hi+3-s];
            win_be[l][c][hi][s] = mode_kec ? patch_i[l].ctr_be[c][4*hi+s] :
                patch_i[l].ctr_be[c][4*hi+3-s];
          end
        end
      end
    end
  end

  // Loop indexes are constants after unrolling: every mode's byte and unit positions are
  // computed apart and selected by mode, so no select has a variable index.
  always_comb begin
    for (int unsigned h = 0; h < HALVES; h++) begin
      for (int unsigned c = 0; c < 2; c++) begin
        for (int unsigned hi = 0; hi < 2; hi++) begin
          logic kec_hit;
          logic s512_hit;
          logic s256_hit;
          kec_hit = (h >= hi) && unit_lo[0][c][(h+UNITS-hi)%UNITS];
          s512_hit = ((h ^ 1) >= hi) && unit_lo[0][c][((h^1)+UNITS-hi)%UNITS];
          s256_hit = (h / 2 < SCHED_WORDS) && (h / 2 >= hi) &&
              unit_lo[h%2][c][(h/2+UNITS-hi)%UNITS];
          half_hit[h][c][hi] = mode_kec ? kec_hit : (mode_512 ? s512_hit : s256_hit);
        end
      end
    end
  end

  // Per buffer byte: the feedback byte and its enable by mode, then the counter bytes (window
  // 1 over window 0 over the feedback); bytes past the longest template never take a patch.
  always_comb begin
    for (int unsigned i = 0; i < BLK_WORDS; i++) begin
      for (int unsigned bb = 0; bb < WORD_BYTES; bb++) begin
        int unsigned h;
        int unsigned s;
        int unsigned ln;
        int unsigned p_kec;
        int unsigned p_512;
        int unsigned p_256;
        logic lim;
        logic fb_en;
        logic [7:0] fb_byte;
        logic [1:0] ctr_use;
        logic [1:0][7:0] ctr_byte;
        logic we;
        h = 2 * i + bb / HBYTES;
        s = bb % HBYTES;
        ln = bb / HBYTES;  // SHA-224/256 lane of this half
        p_kec = WORD_BYTES * i + bb;
        p_512 = WORD_BYTES * i + WORD_BYTES - 1 - bb;
        p_256 = HBYTES * i + HBYTES - 1 - s;
        if (mode_kec) begin
          lim = (p_kec < LIM_KEC);
          fb_en = patch_i[0].fb_be[p_kec%BB_BYTES];
          fb_byte = rot0_w[(WORD_BYTES*i+bb)%SRC_BYTES];
          we = patch_we_i[0];
        end else if (mode_512) begin
          lim = (p_512 < LIM_512);
          fb_en = patch_i[0].fb_be[p_512%BB_BYTES];
          fb_byte = rot0_w[(WORD_BYTES*i+bb)%SRC_BYTES];
          we = patch_we_i[0];
        end else begin
          lim = (i < SCHED_WORDS) && (p_256 < LIM_256);
          fb_en = patch_i[ln].fb_be[p_256%BB_BYTES];
          fb_byte = (ln == 0) ? rot0[p_256%SRC_BYTES] : rot1[p_256%DIG_BYTES];
          we = patch_we_i[ln];
        end
        for (int unsigned c = 0; c < 2; c++) begin
          logic [1:0] be;
          logic [1:0][7:0] by;
          for (int unsigned hi = 0; hi < 2; hi++) begin
            be[hi] = mode_256 ? win_be[ln][c][hi][s] : win_be[0][c][hi][s];
            by[hi] = mode_256 ? win[ln][c][hi][s] : win[0][c][hi][s];
          end
          ctr_use[c]  = (half_hit[h][c][0] && be[0]) || (half_hit[h][c][1] && be[1]);
          ctr_byte[c] = half_hit[h][c][0] ? by[0] : by[1];
        end
        pt_we[i][bb] = we && lim && (fb_en || (|ctr_use));
        pt_d[i][8*bb+:8] = ctr_use[1] ? ctr_byte[1] : (ctr_use[0] ? ctr_byte[0] : fb_byte);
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
      for (int unsigned b = 0; b < WORD_BYTES; b++) begin
        if (words_we[i][b/HBYTES]) begin
          words_q[i][8*b+:8] <= words_d[i][8*b+:8];
        end else if (pt_we[i][b]) begin
          words_q[i][8*b+:8] <= pt_d[i][8*b+:8];
        end
      end
    end
  end

  assign words_o = words_q;

endmodule
