// hce_prng: per-core PRNG of the masked Keccak datapath (INST Trivium instances).
// Function : each instance is Trivium (eSTREAM "Trivium Specifications", 2005) stepped 64 times
//            per cycle (no tap lies within 64 positions of a feedback input). A seed is
//            2 x INST 64-bit words: word 2k = key bits 1..64 of instance k, word 2k + 1 = key
//            bits 65..80 (bits 15:0) and IV bits 1..48 (bits 63:16); IV bits 49..56 hold k, the
//            rest of the IV is zero. After the last word the instances run the 4 x 288
//            initialization steps, then fill a window of two INST x 64-bit halves, one half per
//            cycle. rnd_o is the window's low OUT_W bits; a take consumes them and the window is
//            ready again when both halves were rewritten since (two cycles), so no bit is given
//            twice. After reseed_perms_i permutation starts (0: never) a reseed is due: seed_req_o
//            rises, start_ok_o falls, and the seed is taken as soon as no masked permutation
//            runs (busy_i low). A seed word equal to the word before it pulses seed_rep_o.
// Latency  : seed to first ready: 2 x INST words, then 18 + 2 cycles; take to ready: 2 cycles.
// Handshake: seed valid/ready; rnd_take_i only while rnd_ready_o.
module hce_prng #(
    parameter int unsigned INST  = 13,   // Trivium instances (64 bits each per cycle)
    parameter int unsigned OUT_W = 1600  // bits per take
) (
    input  logic             clk_i,           // eclk
    input  logic             rst_ni,          // eclk reset, active low
    // Seed words (from the entropy crossing)
    input  logic             seed_valid_i,    // seed word offered
    output logic             seed_ready_o,    // seed word taken
    input  logic [     63:0] seed_i,          // seed word
    output logic             seed_req_o,      // a seed is wanted (first seed or reseed due)
    output logic             seed_rep_o,      // the word taken equals the one before (pulse)
    // Reseed policy and permutation events
    input  logic [     15:0] reseed_perms_i,  // permutation starts per seed, 0: no reseed
    input  logic             perm_start_i,    // a masked permutation started (pulse)
    input  logic             busy_i,          // a masked permutation is running
    // Fresh bits
    output logic             rnd_ready_o,     // window fresh
    output logic             start_ok_o,      // window fresh and no reseed due
    input  logic             rnd_take_i,      // window consumed
    output logic [OUT_W-1:0] rnd_o            // fresh bits
);

  localparam int unsigned TRIV_W = 288;
  localparam int unsigned STEPS = 64;  // Trivium steps per cycle
  localparam int unsigned HALF_W = INST * STEPS;
  localparam int unsigned WORDS = 2 * INST;
  localparam int unsigned WCNT_W = $clog2(WORDS);
  localparam int unsigned WARM_CYCLES = 4 * TRIV_W / STEPS;  // 18
  localparam int unsigned WARM_W = $clog2(WARM_CYCLES);

  if (2 * HALF_W < OUT_W) begin : gen_win_err
    $error("hce_prng: two halves of INST x 64 bits must cover OUT_W");
  end
  if (INST > 256) begin : gen_inst_err
    $error("hce_prng: the instance number is an 8-bit IV field");
  end
  if (4 * TRIV_W % STEPS != 0) begin : gen_warm_err
    $error("hce_prng: the initialization must be a whole number of cycles");
  end

  typedef enum logic [1:0] {
    PS_LOAD = 2'd0,  // taking seed words
    PS_WARM = 2'd1,  // Trivium initialization steps
    PS_RUN  = 2'd2   // giving bits
  } hce_prng_state_e;

  // 64 Trivium steps; z collects the keystream bits, bit j from step j.
  function automatic logic [TRIV_W-1:0] triv_step64(logic [TRIV_W-1:0] s_in,
                                                    output logic [STEPS-1:0] z);
    logic [TRIV_W-1:0] s;
    logic t1;
    logic t2;
    logic t3;
    s = s_in;
    for (int unsigned j = 0; j < STEPS; j++) begin
      t1 = s[65] ^ s[92];
      t2 = s[161] ^ s[176];
      t3 = s[242] ^ s[287];
      z[j] = t1 ^ t2 ^ t3;
      t1 = t1 ^ (s[90] & s[91]) ^ s[170];
      t2 = t2 ^ (s[174] & s[175]) ^ s[263];
      t3 = t3 ^ (s[285] & s[286]) ^ s[68];
      s[92:0] = {s[91:0], t3};
      s[176:93] = {s[175:93], t1};
      s[287:177] = {s[286:177], t2};
    end
    return s;
  endfunction

  // Instance state bits 287:64 after the odd seed word of instance k (s_i at index i - 1).
  function automatic logic [TRIV_W-1:64] triv_load_hi(logic [63:0] w, logic [7:0] k);
    logic [TRIV_W-1:64] s;
    s = '0;
    s[79:64] = w[15:0];  // key bits 65..80
    s[140:93] = w[63:16];  // IV bits 1..48
    s[148:141] = k;  // IV bits 49..56
    s[287:285] = 3'b111;
    return s;
  endfunction

  hce_prng_state_e st_q;
  hce_prng_state_e st_d;
  logic [WCNT_W-1:0] wcnt_q;
  logic [WCNT_W-1:0] wcnt_d;
  logic [WARM_W-1:0] warm_q;
  logic [WARM_W-1:0] warm_d;
  logic [1:0] fresh_q;
  logic [1:0] fresh_d;
  logic half_q;
  logic [15:0] perms_q;
  logic [15:0] perms_d;
  logic prev_valid_q;
  logic [63:0] prev_q;
  logic [INST-1:0][TRIV_W-1:0] triv_q;
  logic [INST-1:0][TRIV_W-1:0] triv_next;
  logic [INST-1:0][STEPS-1:0] triv_z;
  logic [1:0][HALF_W-1:0] win_q;
  logic [2*HALF_W-1:0] win_flat;
  logic seed_take;
  logic reseed_due;
  logic gen;
  logic step;

  assign reseed_due = (reseed_perms_i != '0) && (perms_q >= reseed_perms_i);
  assign seed_ready_o = (st_q == PS_LOAD) || ((st_q == PS_RUN) && reseed_due && !busy_i);
  assign seed_take = seed_valid_i && seed_ready_o;
  assign seed_req_o = (st_q == PS_LOAD) || ((st_q == PS_RUN) && reseed_due);
  assign seed_rep_o = seed_take && prev_valid_q && (seed_i == prev_q);
  assign rnd_ready_o = (st_q == PS_RUN) && (fresh_q == 2'd2);
  assign start_ok_o = rnd_ready_o && !reseed_due;
  // Generate while running and the window is not full of unused bits.
  assign gen = (st_q == PS_RUN) && ((fresh_q != 2'd2) || rnd_take_i) && !seed_take;
  assign step = gen || (st_q == PS_WARM);

  // Sequencer: LOAD (words) -> WARM (18 cycles) -> RUN; a reseed word in RUN restarts LOAD.
  always_comb begin
    st_d   = st_q;
    wcnt_d = wcnt_q;
    warm_d = '0;
    unique case (st_q)
      PS_LOAD: begin
        if (seed_take) begin
          wcnt_d = wcnt_q + WCNT_W'(1);
          if (wcnt_q == WCNT_W'(WORDS - 1)) begin
            st_d   = PS_WARM;
            wcnt_d = '0;
          end
        end
      end
      PS_WARM: begin
        warm_d = warm_q + WARM_W'(1);
        if (warm_q == WARM_W'(WARM_CYCLES - 1)) begin
          st_d = PS_RUN;
        end
      end
      PS_RUN: begin
        if (seed_take) begin
          st_d   = PS_LOAD;
          wcnt_d = WCNT_W'(1);
        end
      end
      default: st_d = PS_LOAD;
    endcase
  end

  always_comb begin
    fresh_d = fresh_q;
    if (st_q != PS_RUN) begin
      fresh_d = '0;
    end else if (rnd_take_i) begin
      fresh_d = {1'b0, gen};
    end else if (gen && (fresh_q != 2'd2)) begin
      fresh_d = fresh_q + 2'd1;
    end
  end

  // Permutation starts since the last seed, saturating.
  always_comb begin
    perms_d = perms_q;
    if (st_q == PS_WARM) begin
      perms_d = '0;
    end else if (perm_start_i && (perms_q != '1)) begin
      perms_d = perms_q + 16'd1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_q <= PS_LOAD;
      wcnt_q <= '0;
      warm_q <= '0;
      fresh_q <= '0;
      half_q <= 1'b0;
      perms_q <= '0;
      prev_valid_q <= 1'b0;
    end else begin
      st_q <= st_d;
      wcnt_q <= wcnt_d;
      warm_q <= warm_d;
      fresh_q <= fresh_d;
      perms_q <= perms_d;
      if (gen) begin
        half_q <= !half_q;
      end
      if (seed_take) begin
        prev_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (seed_take) begin
      prev_q <= seed_i;
    end
  end

  // Trivium instances (datapath: no reset; a seed loads every bit before the first use).
  for (genvar k = 0; k < INST; k++) begin : gen_inst
    logic ld_lo;
    logic ld_hi;
    logic [STEPS-1:0] z_k;
    always_comb begin
      triv_next[k] = triv_step64(triv_q[k], z_k);
      triv_z[k] = z_k;
    end
    assign ld_lo = seed_take && (wcnt_q == WCNT_W'(2 * k)) && (st_q == PS_LOAD || k == 0);
    assign ld_hi = seed_take && (wcnt_q == WCNT_W'(2 * k + 1)) && (st_q == PS_LOAD);
    always_ff @(posedge clk_i) begin
      if (ld_lo) begin
        triv_q[k][63:0] <= seed_i;
      end else if (step) begin
        triv_q[k][63:0] <= triv_next[k][63:0];
      end
      if (ld_hi) begin
        triv_q[k][TRIV_W-1:64] <= triv_load_hi(seed_i, 8'(k));
      end else if (step) begin
        triv_q[k][TRIV_W-1:64] <= triv_next[k][TRIV_W-1:64];
      end
    end
  end

  // Window halves, written alternately.
  always_ff @(posedge clk_i) begin
    if (gen) begin
      win_q[half_q] <= triv_z;
    end
  end

  assign win_flat = win_q;
  assign rnd_o = win_flat[OUT_W-1:0];

  if (2 * HALF_W > OUT_W) begin : gen_unused_win
    logic unused_win;
    assign unused_win = ^win_flat[2*HALF_W-1:OUT_W];
  end

endmodule
