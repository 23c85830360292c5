// hce_sha2_round: one SHA-2 compression round (FIPS 180-4 sections 6.2.2 and 6.4.2).
// Function : from the working variables a..h and hkw = h + K_t + W_t (formed one cycle ahead)
//            computes the new a = T1 + T2 and the new e = d + T1. T1 without h is reduced in
//            one carry-save level shared by both paths; each path then ends in one
//            carry-propagate adder. In the 32-bit mode (mode64_i low) every function works on
//            the two halves separately and every adder splits its carry at bit 32, so lane 0
//            (bits 31:0) and lane 1 (bits 63:32) run two SHA-224/256 rounds in lockstep.
// Latency  : combinational; the caller registers a_o and e_o in the state bank.
// Handshake: none.
// Timing   : longest path is Sigma0/Sigma1 (two XOR levels), three carry-save levels and one
//            64-bit carry-propagate adder with the spacer bit at position 32.
module hce_sha2_round
  import hce_pkg::*;
  import hce_core_pkg::*;
(
    input  logic                             mode64_i,  // 1: 64-bit SHA-2, 0: two 32-bit lanes
    input  logic [WORK_VARS-2:0][WORD_W-1:0] work_i,    // a..g at index 0..6 (h is in hkw)
    input  logic [   WORD_W-1:0]             hkw_i,     // h + K_t + W_t of this round
    output logic [   WORD_W-1:0]             a_o,       // next a
    output logic [   WORD_W-1:0]             e_o        // next e
);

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

  // T1 (without h, which is folded into hkw) in carry-save form, shared by both paths.
  assign t1_s = csa_sum(sum1, choose, hkw_i);
  assign t1_c = csa_carry(sum1, choose, hkw_i, split);

  // e = d + T1: one carry-save level, one carry-propagate adder.
  assign e_s = csa_sum(t1_s, t1_c, var_d);
  assign e_c = csa_carry(t1_s, t1_c, var_d, split);
  assign e_o = add_split(e_s, e_c, split);

  // a = T1 + Sigma0(a) + Maj(a, b, c): two carry-save levels, one carry-propagate adder.
  assign a1_s = csa_sum(t1_s, t1_c, sum0);
  assign a1_c = csa_carry(t1_s, t1_c, sum0, split);
  assign a2_s = csa_sum(a1_s, a1_c, majority);
  assign a2_c = csa_carry(a1_s, a1_c, majority, split);
  assign a_o = add_split(a2_s, a2_c, split);

endmodule
