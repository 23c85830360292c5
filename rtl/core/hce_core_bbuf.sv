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
  // A CHAIN template with its padding is one block: at most 64 - 9 bytes (SHA-224/256),
  // 128 - 17 (SHA-384/512) or rate - 1 (Keccak), and the decode keeps the feedback and the
  // counters inside it: bytes from there on (the padding and the length) are never patched.
  localparam int unsigned LIM_256 = MSG_BYTES - 9;
  localparam int unsigned LIM_512 = 2 * MSG_BYTES - 17;
  localparam int unsigned LIM_KEC = BB_BYTES - 1;

  logic [BLK_WORDS-1:0][    WORD_W-1:0]      words_q;
  logic [BLK_WORDS-1:0][     LANES-1:0]      words_we;
  logic [BLK_WORDS-1:0][    WORD_W-1:0]      words_d;
  logic                                      wr_pair;
  logic [BLK_WORDS-1:0]                      word_hit;
  // Patch: per lane, per message byte, the new value and its enable (lane 1: SHA-224/256 only)
  logic [SRC_BYTES-1:0][           7:0]      src0;  // lane 0's step output, byte j in [j]
  logic [DIG_BYTES-1:0][           7:0]      src1;  // lane 1's digest
  logic [ BB_BYTES-1:0][           7:0]      img0;  // output byte p - fb_off in [p]
  logic [MSG_BYTES-1:0][           7:0]      img1;
  logic [    LANES-1:0][  BB_BYTES-1:0][7:0] pt_byte;
  logic [    LANES-1:0][  BB_BYTES-1:0]      pt_be;
  logic [BLK_WORDS-1:0][WORD_BYTES-1:0]      pt_we;  // flop byte takes the patch
  logic [BLK_WORDS-1:0][    WORD_W-1:0]      pt_d;

  if ((SCHED_WORDS * HBYTES != 64) || (H_WORDS * HBYTES != 32) ||
      (BB_BYTES != UNITS * HBYTES) || (UNITS > (1 << BB_UNIT_W))) begin : gen_err_patch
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

  // Step output in message order. Lane 0: SHA-224/256 its half of H0..H7, SHA-384/512 H0..H7
  // (big-endian, H0 first), Keccak state lanes 0..7 (little-endian, lane 0 first); lane 1:
  // its half of H0..H7. H and the state are registered; the select, the byte shift by fb_off,
  // the counter windows and the byte placement are one stage into the buffer flops.
  always_comb begin
    for (int unsigned j = 0; j < SRC_BYTES; j++) begin
      unique case (patch_mode_i)
        MODE_SHA512: src0[j] = h_i[j/WORD_BYTES][WORD_W-1-8*(j%WORD_BYTES)-:8];
        MODE_KECCAK: src0[j] = kec_i[j/WORD_BYTES][8*(j%WORD_BYTES)+:8];
        default:     src0[j] = (j < DIG_BYTES) ? h_i[j/HBYTES][HALF_W-1-8*(j%HBYTES)-:8] : 8'h00;
      endcase
    end
    for (int unsigned j = 0; j < DIG_BYTES; j++) begin
      src1[j] = h_i[j/HBYTES][WORD_W-1-8*(j%HBYTES)-:8];
    end
  end

  assign img0 = {{(BB_BYTES - SRC_BYTES) * 8{1'b0}}, src0} << {patch_i[0].fb_off, 3'b000};
  assign img1 = {{(MSG_BYTES - DIG_BYTES) * 8{1'b0}}, src1} << {patch_i[1].fb_off[5:0], 3'b000};

  // The counter windows over the feedback. A window covers units ctr_word and ctr_word + 1:
  // one compare per unit and window.
  always_comb begin
    logic [1:0][UNITS-1:0] w_lo;  // unit k is the window's first unit
    logic [1:0][UNITS-1:0] w_hi;  // unit k is the window's second unit
    logic [BB_UNIT_W-1:0] k;
    logic [1:0] b;
    for (int unsigned l = 0; l < LANES; l++) begin
      for (int unsigned c = 0; c < 2; c++) begin
        for (int unsigned u = 0; u < UNITS; u++) begin
          w_lo[c][u] = patch_i[l].ctr_en[c] && (patch_i[l].ctr_word[c] == BB_UNIT_W'(u));
          w_hi[c][u] = patch_i[l].ctr_en[c] && (u > 0) &&
              (patch_i[l].ctr_word[c] == BB_UNIT_W'(u - 1));
        end
      end
      for (int unsigned p = 0; p < BB_BYTES; p++) begin
        k = BB_UNIT_W'(p / HBYTES);
        b = 2'(p % HBYTES);
        if (l == 0) begin
          pt_byte[l][p] = img0[p];
        end else begin
          pt_byte[l][p] = (p < MSG_BYTES) ? img1[p%MSG_BYTES] : 8'h00;
        end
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

  // Placement of message byte p in the buffer: SHA-224/256 lane l at word p / 4, half l,
  // big-endian; SHA-384/512 at word p / 8, big-endian; Keccak at word p / 8, little-endian.
  always_comb begin
    int unsigned p;
    int unsigned l;
    for (int unsigned i = 0; i < BLK_WORDS; i++) begin
      for (int unsigned bb = 0; bb < WORD_BYTES; bb++) begin
        p = 0;
        l = 0;
        pt_we[i][bb] = 1'b0;
        pt_d[i][8*bb+:8] = 8'h00;
        unique case (patch_mode_i)
          MODE_SHA512: begin
            p = WORD_BYTES * i + WORD_BYTES - 1 - bb;
            if (p < LIM_512) begin
              pt_we[i][bb] = patch_we_i[0] && pt_be[0][p%BB_BYTES];
              pt_d[i][8*bb+:8] = pt_byte[0][p%BB_BYTES];
            end
          end
          MODE_KECCAK: begin
            p = WORD_BYTES * i + bb;
            if (p < LIM_KEC) begin
              pt_we[i][bb] = patch_we_i[0] && pt_be[0][p%BB_BYTES];
              pt_d[i][8*bb+:8] = pt_byte[0][p%BB_BYTES];
            end
          end
          default: begin
            l = bb / HBYTES;
            p = HBYTES * i + HBYTES - 1 - (bb % HBYTES);
            if ((i < SCHED_WORDS) && (p < LIM_256)) begin
              pt_we[i][bb] = patch_we_i[l] && pt_be[l][p%BB_BYTES];
              pt_d[i][8*bb+:8] = pt_byte[l][p%BB_BYTES];
            end
          end
        endcase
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
