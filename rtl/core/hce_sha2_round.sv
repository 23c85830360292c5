// hce_sha2_round: one SHA-2 compression round (FIPS 180-4 sections 6.2.2 and 6.4.2).
// Function : from the working variables a..h and hkw = h + K_t + W_t (formed one cycle ahead)
//            computes the new a = T1 + T2 and the new e = d + T1. T1 without h is reduced in
//            one carry-save level shared by both paths; each path then ends in one
//            carry-propagate adder. In the 32-bit mode (mode64_i low) every function works on
//            the two halves separately and every adder splits its carry at bit 32, so lane 0
//            (bits 31:0) and lane 1 (bits 63:32) run two SHA-224/256 rounds in lockstep.
//            With ROUNDS = 2 a second round follows in the same cycle (a1_o, e1_o are round
//            t's a and e, a_o and e_o round t+1's): c + hkw1 is resolved beside round t, and
//            hkw1 + Ch + Maj is reduced while the Sigma words of round t+1 form.
// Latency  : combinational; the caller registers the outputs in the state bank.
// Handshake: none.
// Timing   : one round: Sigma0/Sigma1 (two XOR levels), three carry-save levels and one 64-bit
//            carry-propagate adder with the spacer bit at position 32; two rounds: that, then
//            Sigma, two carry-save levels and a second such adder.
module hce_sha2_round
  import hce_pkg::*;
  import hce_core_pkg::*;
#(
    parameter int unsigned ROUNDS = 1  // rounds per cycle, 1 or 2
) (
    input  logic                             mode64_i,  // 1: 64-bit SHA-2, 0: two 32-bit lanes
    input  logic [WORK_VARS-2:0][WORD_W-1:0] work_i,    // a..g at index 0..6 (h is in hkw)
    input  logic [   WORD_W-1:0]             hkw_i,     // h + K_t + W_t of this round
    input  logic [   WORD_W-1:0]             hkw1_i,    // g + K_t+1 + W_t+1 (ROUNDS = 2)
    output logic [   WORD_W-1:0]             a1_o,      // a after round t (ROUNDS = 2)
    output logic [   WORD_W-1:0]             e1_o,      // e after round t (ROUNDS = 2)
    output logic [   WORD_W-1:0]             a_o,       // next a
    output logic [   WORD_W-1:0]             e_o        // next e
);

  if ((ROUNDS != 1) && (ROUNDS != 2)) begin : gen_rounds_err
    $error("hce_sha2_round: ROUNDS must be 1 or 2");
  end

  logic split;
  logic [WORD_W-1:0] var_a;
  logic [WORD_W-1:0] var_b;
  logic [WORD_W-1:0] var_c;
  logic [WORD_W-1:0] var_d;
  logic [WORD_W-1:0] var_e;
  logic [WORD_W-1:0] var_f;
  logic [WORD_W-1:0] var_g;
  logic [WORD_W-1:0] sum1;
  logic [WORD_W-1:0] sum0;
  logic [WORD_W-1:0] choose;
  logic [WORD_W-1:0] majority;
  logic [WORD_W-1:0] t1_s;
  logic [WORD_W-1:0] t1_c;
  logic [WORD_W-1:0] e_s;
  logic [WORD_W-1:0] e_c;
  logic [WORD_W-1:0] a1_s;
  logic [WORD_W-1:0] a1_c;
  logic [WORD_W-1:0] a2_s;
  logic [WORD_W-1:0] a2_c;
  logic [WORD_W-1:0] rnd_a;
  logic [WORD_W-1:0] rnd_e;

  assign split = ~mode64_i;
  assign var_a = work_i[0];
  assign var_b = work_i[1];
  assign var_c = work_i[2];
  assign var_d = work_i[3];
  assign var_e = work_i[4];
  assign var_f = work_i[5];
  assign var_g = work_i[6];

  // Bit functions: Ch and Maj are bitwise and need no lane split.
  assign sum1 = big_sigma1(var_e, mode64_i);
  assign sum0 = big_sigma0(var_a, mode64_i);
  assign choose = (var_e & var_f) ^ (~var_e & var_g);
  assign majority = (var_a & var_b) ^ (var_a & var_c) ^ (var_b & var_c);

  if (ROUNDS == 2) begin : gen_round2
    logic [WORD_W-1:0] c_hkw;
    logic [WORD_W-1:0] sum1_b;
    logic [WORD_W-1:0] sum0_b;
    logic [WORD_W-1:0] choose_b;
    logic [WORD_W-1:0] majority_b;
    logic [WORD_W-1:0] e2_s;
    logic [WORD_W-1:0] e2_c;
    logic [WORD_W-1:0] x_s;
    logic [WORD_W-1:0] x_c;
    logic [WORD_W-1:0] p_s;
    logic [WORD_W-1:0] p_c;
    logic [WORD_W-1:0] y_s;
    logic [WORD_W-1:0] y_c;
    logic [WORD_W-1:0] z_s;
    logic [WORD_W-1:0] z_c;

    // Round t, ordered for the arrival times: Ch, Maj (one gate level) with hkw and d in the
    // first carry-save level, the Sigma words (two XOR levels) after it, so that e is one
    // level and a two levels behind Sigma1 / Sigma0 before their adders.
    assign t1_s = csa_sum(choose, var_d, hkw_i);
    assign t1_c = csa_carry(choose, var_d, hkw_i, split);
    assign e_s = csa_sum(t1_s, t1_c, sum1);
    assign e_c = csa_carry(t1_s, t1_c, sum1, split);
    assign rnd_e = add_split(e_s, e_c, split);
    assign a1_s = csa_sum(choose, majority, hkw_i);
    assign a1_c = csa_carry(choose, majority, hkw_i, split);
    assign a2_s = csa_sum(a1_s, a1_c, sum1);
    assign a2_c = csa_carry(a1_s, a1_c, sum1, split);
    assign x_s = csa_sum(a2_s, a2_c, sum0);
    assign x_c = csa_carry(a2_s, a2_c, sum0, split);
    assign rnd_a = add_split(x_s, x_c, split);

    // Round t+1 works on a' = rnd_a, b' = a, c' = b, d' = c, e' = rnd_e, f' = e, g' = f; its h
    // (g) is already in hkw1. c + hkw1 only needs stored values: it resolves beside round t.
    assign c_hkw = add_split(var_c, hkw1_i, split);
    assign sum1_b = big_sigma1(rnd_e, mode64_i);
    assign sum0_b = big_sigma0(rnd_a, mode64_i);
    assign choose_b = (rnd_e & var_e) ^ (~rnd_e & var_f);
    assign majority_b = (rnd_a & var_a) ^ (rnd_a & var_b) ^ (var_a & var_b);

    // e'' = c + T1' = Sigma1(e') + Ch(e', e, f) + (c + hkw1): one carry-save level.
    assign e2_s = csa_sum(sum1_b, choose_b, c_hkw);
    assign e2_c = csa_carry(sum1_b, choose_b, c_hkw, split);
    assign e_o = add_split(e2_s, e2_c, split);

    // a'' = Sigma1(e') + Ch + hkw1 + Sigma0(a') + Maj: Ch, Maj and hkw1 (one gate level after
    // a' and e') first, the two Sigma words (two XOR levels) in the next two levels.
    assign p_s = csa_sum(choose_b, majority_b, hkw1_i);
    assign p_c = csa_carry(choose_b, majority_b, hkw1_i, split);
    assign y_s = csa_sum(p_s, p_c, sum1_b);
    assign y_c = csa_carry(p_s, p_c, sum1_b, split);
    assign z_s = csa_sum(y_s, y_c, sum0_b);
    assign z_c = csa_carry(y_s, y_c, sum0_b, split);
    assign a_o = add_split(z_s, z_c, split);
    assign a1_o = rnd_a;
    assign e1_o = rnd_e;
  end else begin : gen_round1
    logic unused_round2;
    assign unused_round2 = ^hkw1_i;

    // T1 (without h, which is folded into hkw) in carry-save form, shared by both paths.
    assign t1_s = csa_sum(sum1, choose, hkw_i);
    assign t1_c = csa_carry(sum1, choose, hkw_i, split);

    // e = d + T1: one carry-save level, one carry-propagate adder.
    assign e_s = csa_sum(t1_s, t1_c, var_d);
    assign e_c = csa_carry(t1_s, t1_c, var_d, split);
    assign rnd_e = add_split(e_s, e_c, split);

    // a = T1 + Sigma0(a) + Maj(a, b, c): two carry-save levels, one carry-propagate adder.
    assign a1_s = csa_sum(t1_s, t1_c, sum0);
    assign a1_c = csa_carry(t1_s, t1_c, sum0, split);
    assign a2_s = csa_sum(a1_s, a1_c, majority);
    assign a2_c = csa_carry(a1_s, a1_c, majority, split);
    assign rnd_a = add_split(a2_s, a2_c, split);

    assign a_o = rnd_a;
    assign e_o = rnd_e;
    assign a1_o = '0;
    assign e1_o = '0;
  end

endmodule
