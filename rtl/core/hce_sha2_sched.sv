// hce_sha2_sched: SHA-2 message-schedule word and the h + K + W pre-add stage.
// Function : from the schedule window taps W_t (R0), W_t+1 (R1), W_t+9 (R9) and W_t+14 (R14)
//            computes W_t+16 = sigma1(W_t+14) + W_t+9 + sigma0(W_t+1) + W_t (two carry-save
//            levels and one carry-propagate adder) and registers hkw = h + K_t + W_t for the
//            next round (one carry-save level and one carry-propagate adder), so the round
//            itself never adds h, K or W. h comes from g while the working variables shift in
//            the same cycle (round or chaining step) and from h otherwise. In the 32-bit mode
//            the 32-bit SHA-256 constant is repeated in both halves and every adder splits its
//            carry at bit 32.
// Latency  : w_new_o combinational; hkw_o registered (loaded when hkw_en_i is high).
// Handshake: none.
module hce_sha2_sched
  import hce_pkg::*;
  import hce_core_pkg::*;
(
    input  logic              clk_i,         // eclk
    input  logic              mode64_i,      // 1: 64-bit SHA-2, 0: two 32-bit lanes
    // Schedule window taps
    input  logic [WORD_W-1:0] w0_i,          // R0 = W_t
    input  logic [WORD_W-1:0] w1_i,          // R1 = W_t+1
    input  logic [WORD_W-1:0] w9_i,          // R9 = W_t+9
    input  logic [WORD_W-1:0] w14_i,         // R14 = W_t+14
    output logic [WORD_W-1:0] w_new_o,       // W_t+16, written into R15
    // h + K + W stage
    input  logic [WORD_W-1:0] rom_k_i,       // K_t from the constant ROM
    input  logic [WORD_W-1:0] var_g_i,       // working variable g
    input  logic [WORD_W-1:0] var_h_i,       // working variable h
    input  logic              hkw_from_h_i,  // working variables hold this cycle: take h
    input  logic              hkw_en_i,      // load hkw_o
    input  logic [ LANES-1:0] hkw_clr_i,     // clear these halves of hkw_o (CORE_CLEAR)
    output logic [WORD_W-1:0] hkw_o          // registered h + K + W for the next round
);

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
  assign next_h = hkw_from_h_i ? var_h_i : var_g_i;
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

endmodule
