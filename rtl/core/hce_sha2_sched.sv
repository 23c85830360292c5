// hce_sha2_sched: SHA-2 message-schedule word and the h + K + W pre-add stage.
// Function : from the schedule window taps W_t (R0), W_t+1 (R1), W_t+9 (R9) and W_t+14 (R14)
//            computes W_t+16 = sigma1(W_t+14) + W_t+9 + sigma0(W_t+1) + W_t (two carry-save
//            levels and one carry-propagate adder) and registers hkw = h + K_t + W_t for the
//            next round (one carry-save level and one carry-propagate adder), so the round
//            itself never adds h, K or W. h comes from g while the working variables shift in
//            the same cycle (round or chaining step) and from h otherwise. In the 32-bit mode
//            the 32-bit SHA-256 constant is repeated in both halves and every adder splits its
//            carry at bit 32. With ROUNDS = 2 the window shifts by two: w_new1_o is W_t+17
//            from R1, R2, R10 and R15 (independent of W_t+16), and hkw1_o = g + K_t+1 + W_t+1
//            is registered beside hkw_o; their h sources are (h, g) while a..h hold, (g, f)
//            when they shift by one (chaining step) and (f, e) when they shift by two (round).
// Latency  : w_new_o, w_new1_o combinational; hkw_o, hkw1_o registered (on hkw_en_i).
// Handshake: none.
module hce_sha2_sched
  import hce_pkg::*;
  import hce_core_pkg::*;
#(
    parameter int unsigned ROUNDS = 1  // rounds per cycle, 1 or 2
) (
    input  logic              clk_i,         // eclk
    input  logic              mode64_i,      // 1: 64-bit SHA-2, 0: two 32-bit lanes
    // Schedule window taps
    input  logic [WORD_W-1:0] w0_i,          // R0 = W_t
    input  logic [WORD_W-1:0] w1_i,          // R1 = W_t+1
    input  logic [WORD_W-1:0] w9_i,          // R9 = W_t+9
    input  logic [WORD_W-1:0] w14_i,         // R14 = W_t+14
    output logic [WORD_W-1:0] w_new_o,       // W_t+16, written into R15 (R14 with ROUNDS 2)
    input  logic [WORD_W-1:0] w2_i,          // R2 = W_t+2 (ROUNDS = 2)
    input  logic [WORD_W-1:0] w10_i,         // R10 = W_t+10 (ROUNDS = 2)
    input  logic [WORD_W-1:0] w15_i,         // R15 = W_t+15 (ROUNDS = 2)
    output logic [WORD_W-1:0] w_new1_o,      // W_t+17, written into R15 (ROUNDS = 2)
    // h + K + W stage
    input  logic [WORD_W-1:0] rom_k_i,       // K_t from the constant ROM
    input  logic [WORD_W-1:0] var_g_i,       // working variable g
    input  logic [WORD_W-1:0] var_h_i,       // working variable h
    input  logic [WORD_W-1:0] rom_k1_i,      // K_t+1 (ROUNDS = 2)
    input  logic [WORD_W-1:0] var_e_i,       // working variable e (ROUNDS = 2)
    input  logic [WORD_W-1:0] var_f_i,       // working variable f (ROUNDS = 2)
    input  logic              hkw_from_h_i,  // working variables hold this cycle: take h
    input  logic              shift2_i,      // a..h shift by two this cycle (ROUNDS = 2)
    input  logic              hkw_en_i,      // load hkw_o
    input  logic [ LANES-1:0] hkw_clr_i,     // clear these halves of hkw_o (CORE_CLEAR)
    output logic [WORD_W-1:0] hkw_o,         // registered h + K + W for the next round
    output logic [WORD_W-1:0] hkw1_o         // registered g + K + W for the round after it
);

  if ((ROUNDS != 1) && (ROUNDS != 2)) begin : gen_rounds_err
    $error("hce_sha2_sched: ROUNDS must be 1 or 2");
  end

  logic split;
  logic [WORD_W-1:0] k_word;
  logic [WORD_W-1:0] next_h;
  logic [WORD_W-1:0] sig1;
  logic [WORD_W-1:0] sig0;
  logic [WORD_W-1:0] w1_s;
  logic [WORD_W-1:0] w1_c;
  logic [WORD_W-1:0] w2_s;
  logic [WORD_W-1:0] w2_c;
  logic [WORD_W-1:0] hkw_s;
  logic [WORD_W-1:0] hkw_c;
  logic [WORD_W-1:0] hkw_d;
  logic [WORD_W-1:0] hkw_q;
  logic [LANES-1:0] hkw_we;

  assign split = ~mode64_i;

  // Message schedule word.
  assign sig1 = small_sigma1(w14_i, mode64_i);
  assign sig0 = small_sigma0(w1_i, mode64_i);
  assign w1_s = csa_sum(sig1, w9_i, sig0);
  assign w1_c = csa_carry(sig1, w9_i, sig0, split);
  assign w2_s = csa_sum(w1_s, w1_c, w0_i);
  assign w2_c = csa_carry(w1_s, w1_c, w0_i, split);
  assign w_new_o = add_split(w2_s, w2_c, split);

  // h + K + W of the next round.
  assign k_word = mode64_i ? rom_k_i : {2{rom_k_i[HALF_W-1:0]}};
  assign next_h = hkw_from_h_i ? var_h_i : (((ROUNDS == 2) && shift2_i) ? var_f_i : var_g_i);
  assign hkw_s = csa_sum(next_h, k_word, w0_i);
  assign hkw_c = csa_carry(next_h, k_word, w0_i, split);

  // One enable per 32-bit half: a CORE_CLEAR of one lane leaves the other lane's half.
  always_comb begin
    hkw_d = add_split(hkw_s, hkw_c, split);
    for (int unsigned l = 0; l < LANES; l++) begin
      hkw_we[l] = hkw_en_i || hkw_clr_i[l];
      if (hkw_clr_i[l]) begin
        hkw_d[l*HALF_W+:HALF_W] = '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < LANES; l++) begin
      if (hkw_we[l]) begin
        hkw_q[l*HALF_W+:HALF_W] <= hkw_d[l*HALF_W+:HALF_W];
      end
    end
  end

  assign hkw_o = hkw_q;

  if (ROUNDS == 2) begin : gen_sched2
    logic [WORD_W-1:0] sig1_b;
    logic [WORD_W-1:0] sig0_b;
    logic [WORD_W-1:0] wb1_s;
    logic [WORD_W-1:0] wb1_c;
    logic [WORD_W-1:0] wb2_s;
    logic [WORD_W-1:0] wb2_c;
    logic [WORD_W-1:0] k1_word;
    logic [WORD_W-1:0] next_g;
    logic [WORD_W-1:0] hkw1_s;
    logic [WORD_W-1:0] hkw1_c;
    logic [WORD_W-1:0] hkw1_d;
    logic [WORD_W-1:0] hkw1_q;

    // W_t+17 = sigma1(W_t+15) + W_t+10 + sigma0(W_t+2) + W_t+1.
    assign sig1_b = small_sigma1(w15_i, mode64_i);
    assign sig0_b = small_sigma0(w2_i, mode64_i);
    assign wb1_s = csa_sum(sig1_b, w10_i, sig0_b);
    assign wb1_c = csa_carry(sig1_b, w10_i, sig0_b, split);
    assign wb2_s = csa_sum(wb1_s, wb1_c, w1_i);
    assign wb2_c = csa_carry(wb1_s, wb1_c, w1_i, split);
    assign w_new1_o = add_split(wb2_s, wb2_c, split);

    // h + K + W of the second round of the next pair: its h is the first one's g.
    assign k1_word = mode64_i ? rom_k1_i : {2{rom_k1_i[HALF_W-1:0]}};
    assign next_g = hkw_from_h_i ? var_g_i : (shift2_i ? var_e_i : var_f_i);
    assign hkw1_s = csa_sum(next_g, k1_word, w1_i);
    assign hkw1_c = csa_carry(next_g, k1_word, w1_i, split);

    always_comb begin
      hkw1_d = add_split(hkw1_s, hkw1_c, split);
      for (int unsigned l = 0; l < LANES; l++) begin
        if (hkw_clr_i[l]) begin
          hkw1_d[l*HALF_W+:HALF_W] = '0;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      for (int unsigned l = 0; l < LANES; l++) begin
        if (hkw_we[l]) begin
          hkw1_q[l*HALF_W+:HALF_W] <= hkw1_d[l*HALF_W+:HALF_W];
        end
      end
    end

    assign hkw1_o = hkw1_q;
  end else begin : gen_sched1
    logic unused_sched2;
    assign unused_sched2 = ^{w2_i, w10_i, w15_i, rom_k1_i, var_e_i, var_f_i, shift2_i};
    assign w_new1_o = '0;
    assign hkw1_o = '0;
  end

endmodule
