// hce_keccak_round_masked: first-order masked Keccak-f[1600] round on two shares (FIPS 202
// section 3.3; the state is A = S0 xor S1, lane x + 5y at index x + 5y).
// Function : a round takes an N and a C cycle; a permutation starts with an L cycle.
//            L (lin_i):  S_s' = pi(rho(theta(S_s xor B_s xor M))) per share s, with the
//                        block-buffer share B_s on the lanes of absorb_mask_i and the
//                        refresh mask M = rnd_i added to both shares.
//            N (dom_en_i): the 320 masked chi rows load their DOM registers from S0, S1 with
//                        z = rnd_i (bit b of lane i is z of row bit (i mod 5) at row i/5, b).
//            C (otherwise): q_s = the rows' compressed shares, q0 lane 0 xor rc_i (iota);
//                        S_s' = pi(rho(theta(q_s))) (the next round's linear layer), or q_s
//                        when last_i (round 23: the state at rest).
//            theta, rho, pi and iota are linear and run on each share alone; only chi's
//            cross-domain products combine the shares, each masked by its fresh bit and
//            registered in hce_keccak_chi_masked before it meets a same-domain term.
// Latency  : state0_o, state1_o combinational (L and C cycles); the caller writes them to the
//            share banks. The DOM registers load at dom_en_i and hold otherwise.
// Handshake: none; the caller gives fresh rnd_i in every L and N cycle (never reused).
// Timing   : C: one XOR (compress), theta (11-input parity), the L/C select: about eight gate
//            levels; N: one AND and one XOR before the DOM flops.
module hce_keccak_round_masked
  import hce_pkg::*;
  import hce_core_pkg::*;
(
    input  logic                                      clk_i,          // eclk
    // Cycle controls (at most one of lin_i, dom_en_i)
    input  logic                                      lin_i,          // L cycle
    input  logic                                      dom_en_i,       // N cycle: DOM registers load
    input  logic                                      last_i,         // C cycle of round 23
    // Shares, block-buffer shares, randomness, round constant
    input  logic [       STATE_WORDS-1:0][WORD_W-1:0] state0_i,       // share bank 0
    input  logic [       STATE_WORDS-1:0][WORD_W-1:0] state1_i,       // share bank 1
    input  logic [         BLK_WORDS-1:0]             absorb_mask_i,  // lanes absorbing (L)
    input  logic [         BLK_WORDS-1:0][WORD_W-1:0] absorb0_i,      // block-buffer share 0
    input  logic [         BLK_WORDS-1:0][WORD_W-1:0] absorb1_i,      // block-buffer share 1
    input  logic [STATE_WORDS*WORD_W-1:0]             rnd_i,          // fresh bits (M or z)
    input  logic [            WORD_W-1:0]             rc_i,           // round constant
    // Next share values (L and C cycles)
    output logic [       STATE_WORDS-1:0][WORD_W-1:0] state0_o,       // share 0
    output logic [       STATE_WORDS-1:0][WORD_W-1:0] state1_o        // share 1
);

  localparam int unsigned ROWS = 5;

  typedef logic [STATE_WORDS-1:0][WORD_W-1:0] kec_state_t;

  kec_state_t q0;
  kec_state_t q1;
  kec_state_t lin0_in;
  kec_state_t lin1_in;
  kec_state_t lin0_out;
  kec_state_t lin1_out;

  // chi: 5 rows of 5 lanes, 64 bit positions each; one DOM row per (y, bit).
  for (genvar y = 0; y < ROWS; y++) begin : gen_row_y
    for (genvar b = 0; b < WORD_W; b++) begin : gen_row_b
      logic [ROWS-1:0] row_a0;
      logic [ROWS-1:0] row_a1;
      logic [ROWS-1:0] row_z;
      logic [ROWS-1:0] row_q0;
      logic [ROWS-1:0] row_q1;
      for (genvar x = 0; x < ROWS; x++) begin : gen_row_x
        assign row_a0[x] = state0_i[x+ROWS*y][b];
        assign row_a1[x] = state1_i[x+ROWS*y][b];
        assign row_z[x] = rnd_i[(x+ROWS*y)*WORD_W+b];
        assign q0[x+ROWS*y][b] = row_q0[x];
        assign q1[x+ROWS*y][b] = row_q1[x];
      end
      hce_keccak_chi_masked u_chi (
          .clk_i(clk_i),
          .en_i (dom_en_i),
          .a0_i (row_a0),
          .a1_i (row_a1),
          .z_i  (row_z),
          .q0_o (row_q0),
          .q1_o (row_q1)
      );
    end
  end

  // Linear-layer inputs: L takes the banks with absorb and refresh, C the compressed chi
  // output with iota on share 0.
  always_comb begin
    for (int unsigned i = 0; i < STATE_WORDS; i++) begin
      if (lin_i) begin
        lin0_in[i] = state0_i[i] ^ rnd_i[i*WORD_W+:WORD_W];
        lin1_in[i] = state1_i[i] ^ rnd_i[i*WORD_W+:WORD_W];
        if ((i < BLK_WORDS) && absorb_mask_i[i%BLK_WORDS]) begin
          lin0_in[i] = lin0_in[i] ^ absorb0_i[i%BLK_WORDS];
          lin1_in[i] = lin1_in[i] ^ absorb1_i[i%BLK_WORDS];
        end
      end else begin
        lin0_in[i] = (i == 0) ? (q0[i] ^ rc_i) : q0[i];
        lin1_in[i] = q1[i];
      end
    end
  end

  assign lin0_out = keccak_theta_rho_pi(lin0_in);
  assign lin1_out = keccak_theta_rho_pi(lin1_in);

  assign state0_o = (last_i && !lin_i) ? lin0_in : lin0_out;
  assign state1_o = (last_i && !lin_i) ? lin1_in : lin1_out;

endmodule
