// hce_core_pkg: definitions private to the unified core (hce_core and its submodules).
// Function : datapath modes, state-bank lane map, constant-ROM map, round counts, and the
//            carry-save and split-carry adder functions shared by the SHA-2 datapath.
// Latency  : none (definitions only).
// Handshake: none.
// The adders split their carry at bit 32 in the dual-lane SHA-224/256 mode: lane 0 uses bits
// 31:0, lane 1 bits 63:32, and no carry crosses from bit 31 into bit 32.
package hce_core_pkg;

  import hce_pkg::*;

  // ---------------------------------------------------------------------------------------------
  // Datapath mode of the core (derived from the algorithms of the lanes that run)
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    MODE_SHA256 = 2'd0,  // SHA-224/256: two 32-bit lanes in lockstep
    MODE_SHA512 = 2'd1,  // SHA-384/512, SHA-512/224, SHA-512/256: one 64-bit lane
    MODE_KECCAK = 2'd2   // SHA-3, SHAKE, cSHAKE: Keccak-f[1600]
  } hce_core_mode_e;

  // ---------------------------------------------------------------------------------------------
  // State bank: 25 lanes of 64 bits, two parity groups (32-bit halves) per lane
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned HALF_W = WORD_W / 2;  // 32: one parity group, one SHA-256 lane
  localparam int unsigned PAR_GROUPS = 2;  // parity groups per bank lane
  localparam int unsigned SCHED_WORDS = 16;  // SHA-2 message-schedule window R0..R15
  localparam int unsigned WORK_BASE = 16;  // SHA-2 working variables a..h in R16..R23
  localparam int unsigned WORK_VARS = 8;
  localparam int unsigned H_WORDS = 8;  // SHA-2 chaining value H0..H7

  // Working-variable lanes (SHA-2 interpretation of the bank)
  localparam int unsigned R_A = WORK_BASE + 0;
  localparam int unsigned R_B = WORK_BASE + 1;
  localparam int unsigned R_C = WORK_BASE + 2;
  localparam int unsigned R_D = WORK_BASE + 3;
  localparam int unsigned R_E = WORK_BASE + 4;
  localparam int unsigned R_F = WORK_BASE + 5;
  localparam int unsigned R_G = WORK_BASE + 6;
  localparam int unsigned R_H = WORK_BASE + 7;

  // ---------------------------------------------------------------------------------------------
  // Round counts and the chaining update
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned SHA256_ROUNDS = 64;
  localparam int unsigned SHA512_ROUNDS = 80;
  localparam int unsigned KECCAK_ROUNDS = 24;
  localparam int unsigned CHAIN_STEPS = 4;  // two adders, eight H words
  localparam int unsigned CNT_W = 7;  // round counter, 0..SHA512_ROUNDS
  localparam int unsigned CHAIN_CNT_W = $clog2(CHAIN_STEPS);

  // ---------------------------------------------------------------------------------------------
  // Constant ROM: SHA-256 K at 0-63, SHA-512 K at 64-143, Keccak RC at 144-167
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned ROM_DEPTH = 168;
  localparam int unsigned ROM_ADDR_W = 8;
  localparam logic [ROM_ADDR_W-1:0] ROM_BASE_SHA256 = 8'd0;
  localparam logic [ROM_ADDR_W-1:0] ROM_BASE_SHA512 = 8'd64;
  localparam logic [ROM_ADDR_W-1:0] ROM_BASE_KECCAK = 8'd144;

  // ---------------------------------------------------------------------------------------------
  // Block-buffer pair writes (SHA-224/256)
  // ---------------------------------------------------------------------------------------------
  // Write indexes BB_PAIR_BASE + k (k = 0..7; buffer words end at 20) address the schedule
  // words W_2k and W_2k+1 together: data bits 31:0 go to word 2k, bits 63:32 to word 2k+1, each
  // in the halves of half_mask (one lane). So a single SHA-224/256 lane writes 64 bits of its
  // block per cycle, the same rate as a 64-bit or Keccak word; the buffer contents are those of
  // two single-word writes.
  localparam logic [4:0] BB_PAIR_BASE = 5'd24;  // index bits 4:3 = 2'b11 select a pair

  // Keccak rate in lanes per algorithm, as a mask over the 21 block-buffer words.
  function automatic logic [BLK_WORDS-1:0] keccak_rate_mask(hce_alg_e alg);
    logic [7:0] rate_bytes;
    logic [BLK_WORDS-1:0] mask;
    rate_bytes = alg_block_bytes(alg);
    for (int unsigned i = 0; i < BLK_WORDS; i++) begin
      mask[i] = (8 * i) < rate_bytes;
    end
    return mask;
  endfunction

  // Keccak-f[1600] linear steps (FIPS 202 section 3.2), lane x + 5y at index x + 5y: theta,
  // then rho and pi, B[y, 2x + 3y] = rot(A[x, y] xor D[x], r[x, y]). Shared by the round
  // (hce_keccak_round) and, share by share, by the masked round (hce_keccak_round_masked).
  localparam int unsigned KECCAK_ROWS = 5;
  // rho rotation offsets r[x, y] at index x + 5y (FIPS 202 section 3.2.2, Table 2).
  localparam int unsigned KECCAK_RHO_OFFSET[STATE_WORDS] = '{
      0,
      1,
      62,
      28,
      27,
      36,
      44,
      6,
      55,
      20,
      3,
      10,
      43,
      25,
      39,
      41,
      45,
      15,
      21,
      8,
      18,
      2,
      61,
      56,
      14
  };

  function automatic logic [WORD_W-1:0] rotl64(logic [WORD_W-1:0] x, int unsigned n);
    return (n == 0) ? x : ((x << n) | (x >> (WORD_W - n)));
  endfunction

  function automatic logic [STATE_WORDS-1:0][WORD_W-1:0] keccak_theta_rho_pi(
      logic [STATE_WORDS-1:0][WORD_W-1:0] a);
    logic [KECCAK_ROWS-1:0][WORD_W-1:0] col_parity;
    logic [KECCAK_ROWS-1:0][WORD_W-1:0] theta_d;
    logic [STATE_WORDS-1:0][WORD_W-1:0] b;
    for (int unsigned x = 0; x < KECCAK_ROWS; x++) begin
      col_parity[x] = a[x] ^ a[x+5] ^ a[x+10] ^ a[x+15] ^ a[x+20];
    end
    for (int unsigned x = 0; x < KECCAK_ROWS; x++) begin
      theta_d[x] = col_parity[(x+4)%KECCAK_ROWS] ^ rotl64(col_parity[(x+1)%KECCAK_ROWS], 1);
    end
    for (int unsigned x = 0; x < KECCAK_ROWS; x++) begin
      for (int unsigned y = 0; y < KECCAK_ROWS; y++) begin
        b[y+KECCAK_ROWS*((2*x+3*y)%KECCAK_ROWS)] =
            rotl64(a[x+KECCAK_ROWS*y] ^ theta_d[x], KECCAK_RHO_OFFSET[x+KECCAK_ROWS*y]);
      end
    end
    return b;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Split-carry arithmetic. split = 1 cuts the carry from bit 31 into bit 32.
  // ---------------------------------------------------------------------------------------------
  // Carry-save sum of three operands.
  function automatic logic [WORD_W-1:0] csa_sum(logic [WORD_W-1:0] x, logic [WORD_W-1:0] y,
                                                logic [WORD_W-1:0] z);
    return x ^ y ^ z;
  endfunction

  // Carry-save carry vector of three operands, shifted to its weight; bit 32 is cleared when
  // the carry is split.
  function automatic logic [WORD_W-1:0] csa_carry(logic [WORD_W-1:0] x, logic [WORD_W-1:0] y,
                                                  logic [WORD_W-1:0] z, logic split);
    logic [WORD_W-1:0] maj;
    logic [WORD_W-1:0] carry;
    maj = (x & y) | (x & z) | (y & z);
    carry = {maj[WORD_W-2:0], 1'b0};
    carry[HALF_W] = maj[HALF_W-1] & ~split;
    return carry;
  endfunction

  // Carry-propagate adder with a split carry: one 65-bit addition with a spacer bit at
  // position 32 that propagates the carry (1 + 0) or kills it (0 + 0).
  function automatic logic [WORD_W-1:0] add_split(logic [WORD_W-1:0] x, logic [WORD_W-1:0] y,
                                                  logic split);
    logic [WORD_W:0] xs;
    logic [WORD_W:0] ys;
    logic [WORD_W:0] sum;
    xs  = {x[WORD_W-1:HALF_W], ~split, x[HALF_W-1:0]};
    ys  = {y[WORD_W-1:HALF_W], 1'b0, y[HALF_W-1:0]};
    sum = xs + ys;
    return {sum[WORD_W:HALF_W+1], sum[HALF_W-1:0]};
  endfunction

  // ---------------------------------------------------------------------------------------------
  // SHA-2 bit functions (FIPS 180-4 section 4.1.2 and 4.1.3), on both 32-bit lanes or on 64 bits
  // ---------------------------------------------------------------------------------------------
  function automatic logic [HALF_W-1:0] rotr32(logic [HALF_W-1:0] x, int unsigned n);
    return (x >> n) | (x << (HALF_W - n));
  endfunction

  function automatic logic [WORD_W-1:0] rotr64(logic [WORD_W-1:0] x, int unsigned n);
    return (x >> n) | (x << (WORD_W - n));
  endfunction

  // Applies a 32-bit function to both halves.
  function automatic logic [WORD_W-1:0] big_sigma0(logic [WORD_W-1:0] x, logic mode64);
    logic [WORD_W-1:0] r32;
    logic [WORD_W-1:0] r64;
    for (int unsigned l = 0; l < 2; l++) begin
      r32[l*HALF_W+:HALF_W] = rotr32(x[l*HALF_W+:HALF_W], 2) ^ rotr32(x[l*HALF_W+:HALF_W], 13) ^
          rotr32(x[l*HALF_W+:HALF_W], 22);
    end
    r64 = rotr64(x, 28) ^ rotr64(x, 34) ^ rotr64(x, 39);
    return mode64 ? r64 : r32;
  endfunction

  function automatic logic [WORD_W-1:0] big_sigma1(logic [WORD_W-1:0] x, logic mode64);
    logic [WORD_W-1:0] r32;
    logic [WORD_W-1:0] r64;
    for (int unsigned l = 0; l < 2; l++) begin
      r32[l*HALF_W+:HALF_W] = rotr32(x[l*HALF_W+:HALF_W], 6) ^ rotr32(x[l*HALF_W+:HALF_W], 11) ^
          rotr32(x[l*HALF_W+:HALF_W], 25);
    end
    r64 = rotr64(x, 14) ^ rotr64(x, 18) ^ rotr64(x, 41);
    return mode64 ? r64 : r32;
  endfunction

  function automatic logic [WORD_W-1:0] small_sigma0(logic [WORD_W-1:0] x, logic mode64);
    logic [WORD_W-1:0] r32;
    logic [WORD_W-1:0] r64;
    for (int unsigned l = 0; l < 2; l++) begin
      r32[l*HALF_W+:HALF_W] = rotr32(x[l*HALF_W+:HALF_W], 7) ^ rotr32(x[l*HALF_W+:HALF_W], 18) ^
          (x[l*HALF_W+:HALF_W] >> 3);
    end
    r64 = rotr64(x, 1) ^ rotr64(x, 8) ^ (x >> 7);
    return mode64 ? r64 : r32;
  endfunction

  function automatic logic [WORD_W-1:0] small_sigma1(logic [WORD_W-1:0] x, logic mode64);
    logic [WORD_W-1:0] r32;
    logic [WORD_W-1:0] r64;
    for (int unsigned l = 0; l < 2; l++) begin
      r32[l*HALF_W+:HALF_W] = rotr32(x[l*HALF_W+:HALF_W], 17) ^ rotr32(x[l*HALF_W+:HALF_W], 19) ^
          (x[l*HALF_W+:HALF_W] >> 10);
    end
    r64 = rotr64(x, 19) ^ rotr64(x, 61) ^ (x >> 6);
    return mode64 ? r64 : r32;
  endfunction

  localparam int unsigned BANK_ROWS = 5;  // the bank (and midstate store) as 5 x 5 words

  // Parity reports over the 25 bank lanes or midstate words (core control, midstate store):
  // two or more bits set, without an adder: pairs inside each row of five, then pairs of rows
  // (two AND-OR levels each).
  function automatic logic two_or_more(logic [STATE_WORDS-1:0] v);
    logic [BANK_ROWS-1:0] row_any;
    logic two;
    two = 1'b0;
    for (int unsigned r = 0; r < BANK_ROWS; r++) begin
      row_any[r] = |v[r*BANK_ROWS+:BANK_ROWS];
      for (int unsigned i = 0; i < BANK_ROWS; i++) begin
        for (int unsigned j = i + 1; j < BANK_ROWS; j++) begin
          two = two | (v[r*BANK_ROWS+i] & v[r*BANK_ROWS+j]);
        end
      end
    end
    for (int unsigned i = 0; i < BANK_ROWS; i++) begin
      for (int unsigned j = i + 1; j < BANK_ROWS; j++) begin
        two = two | (row_any[i] & row_any[j]);
      end
    end
    return two;
  endfunction

  // Index of the lowest set bit (0 when none is set).
  function automatic logic [STATE_IDX_W-1:0] lowest_set(logic [STATE_WORDS-1:0] v);
    logic [STATE_IDX_W-1:0] idx;
    idx = '0;
    for (int i = STATE_WORDS - 1; i >= 0; i--) begin
      if (v[i]) begin
        idx = STATE_IDX_W'(i);
      end
    end
    return idx;
  endfunction

endpackage
