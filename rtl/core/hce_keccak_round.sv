// hce_keccak_round: one round of Keccak-f[1600] (FIPS 202 section 3.3), with optional absorb.
// Function : state_o = iota(chi(pi(rho(theta(A))))) with A = state_i, or A = state_i xor the
//            block-buffer words for the lanes set in absorb_mask_i (the absorb of a rate block
//            in the cycle that starts the permutation). Lane x + 5y of the state is A[x, y].
// Latency  : combinational; the caller registers state_o in the state bank.
// Handshake: none.
// Timing   : absorb XOR, theta (column parity of 5 lanes, then two more XORs), rho and pi
//            (wiring), chi (NOT-AND-XOR), iota (XOR on lane 0): about ten gate levels.
module hce_keccak_round
  import hce_pkg::*;
  import hce_core_pkg::*;
(
    input  logic [STATE_WORDS-1:0][WORD_W-1:0] state_i,        // lanes before the round
    input  logic [  BLK_WORDS-1:0]             absorb_mask_i,  // lanes that absorb a word
    input  logic [  BLK_WORDS-1:0][WORD_W-1:0] absorb_i,       // block-buffer words
    input  logic [     WORD_W-1:0]             rc_i,           // round constant
    output logic [STATE_WORDS-1:0][WORD_W-1:0] state_o         // lanes after the round
);

  localparam int unsigned ROWS = 5;

  logic [STATE_WORDS-1:0][WORD_W-1:0] lane_in;
  logic [STATE_WORDS-1:0][WORD_W-1:0] pi_out;
  logic [STATE_WORDS-1:0][WORD_W-1:0] chi_out;

  // Absorb: the rate lanes take the block-buffer words; the capacity lanes pass unchanged.
  always_comb begin
    lane_in = state_i;
    for (int unsigned i = 0; i < BLK_WORDS; i++) begin
      if (absorb_mask_i[i]) begin
        lane_in[i] = state_i[i] ^ absorb_i[i];
      end
    end
  end

  // theta, rho and pi
  assign pi_out = keccak_theta_rho_pi(lane_in);

  // chi
  always_comb begin
    for (int unsigned x = 0; x < ROWS; x++) begin
      for (int unsigned y = 0; y < ROWS; y++) begin
        chi_out[x+ROWS*y] = pi_out[x+ROWS*y] ^
            (~pi_out[(x+1)%ROWS+ROWS*y] & pi_out[(x+2)%ROWS+ROWS*y]);
      end
    end
  end

  // iota
  always_comb begin
    state_o = chi_out;
    state_o[0] = chi_out[0] ^ rc_i;
  end

endmodule
