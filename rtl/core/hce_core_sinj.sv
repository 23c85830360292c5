// hce_core_sinj: silent-fault injection in front of the state bank (one per core, eclk).
// Function : on the next round write of bank lane inj_i.bit_a after inj_i.arm rises, flips
//            bit inj_i.bit_b (and bit_b ^ 32 with dbl) of the value written, before the bank.
//            The bank generates the lane's parity from the value it is given, so data and
//            parity change together and the lane parity cannot see the fault. Lanes: Keccak any
//            lane 0..24 (the Keccak-round output); SHA-2 the round outputs a (R_A) and e (R_E),
//            with two rounds per cycle also b (R_B, first round's a) and f (R_F, first round's
//            e), and the schedule word(s) written by a schedule step (R15; R14 and R15 with two
//            rounds). Other lanes and writes pass unchanged. Fires once per arm.
// Latency  : combinational on the data; fired_o one cycle after the flipped write.
// Handshake: none; fired_o is a pulse.
module hce_core_sinj
  import hce_pkg::*;
  import hce_core_pkg::*;
#(
    parameter int unsigned ROUNDS = 1  // SHA-2 rounds per cycle, 1 or 2
) (
    input  logic                                       clk_i,        // eclk
    input  logic                                       rst_ni,       // injection control only
    // Injection request: bit_a = bank lane, bit_b = data bit
    input  hce_ecc_inj_t                               inj_i,
    output logic                                       fired_o,      // the flip was written (pulse)
    // Bank write controls of the cycle (from the core controller)
    input  logic                                       kec_round_i,  // lanes <- Keccak round
    input  logic                                       sha_round_i,  // a..h <- round
    input  logic                                       sha_step_i,   // schedule window shifts
    // Values on their way to the bank, and the same values as the bank takes them
    input  logic         [STATE_WORDS-1:0][WORD_W-1:0] kec_state_i,
    input  logic         [     WORD_W-1:0]             a_new_i,
    input  logic         [     WORD_W-1:0]             e_new_i,
    input  logic         [     WORD_W-1:0]             a_mid_i,
    input  logic         [     WORD_W-1:0]             e_mid_i,
    input  logic         [     WORD_W-1:0]             w_new_i,
    input  logic         [     WORD_W-1:0]             w_new1_i,
    output logic         [STATE_WORDS-1:0][WORD_W-1:0] kec_state_o,
    output logic         [     WORD_W-1:0]             a_new_o,
    output logic         [     WORD_W-1:0]             e_new_o,
    output logic         [     WORD_W-1:0]             a_mid_o,
    output logic         [     WORD_W-1:0]             e_mid_o,
    output logic         [     WORD_W-1:0]             w_new_o,
    output logic         [     WORD_W-1:0]             w_new1_o
);

  if ((ROUNDS != 1) && (ROUNDS != 2)) begin : gen_rounds_err
    $error("hce_core_sinj: ROUNDS must be 1 or 2");
  end

  // Bank lanes of the SHA-2 values (two rounds per cycle: the first round's a and e go to b
  // and f, the two new schedule words to R14 and R15).
  localparam int unsigned LaneW = (ROUNDS == 2) ? SCHED_WORDS - 2 : SCHED_WORDS - 1;
  localparam int unsigned LaneW1 = SCHED_WORDS - 1;

  logic              live;  // armed and not yet fired
  logic [WORD_W-1:0] mask;
  logic              hit_kec;
  logic              hit_a;
  logic              hit_e;
  logic              hit_a_mid;
  logic              hit_e_mid;
  logic              hit_w;
  logic              hit_w1;
  logic              fire;
  logic              done_q;
  logic              fired_q;

  assign live = inj_i.arm && !done_q;

  always_comb begin
    mask = '0;
    mask[inj_i.bit_b[5:0]] = 1'b1;
    if (inj_i.dbl) begin
      mask[inj_i.bit_b[5:0]^6'd32] = 1'b1;
    end
  end

  assign hit_kec   = live && kec_round_i && (inj_i.bit_a < 8'(STATE_WORDS));
  assign hit_a     = live && sha_round_i && (inj_i.bit_a == 8'(R_A));
  assign hit_e     = live && sha_round_i && (inj_i.bit_a == 8'(R_E));
  assign hit_a_mid = live && sha_round_i && (ROUNDS == 2) && (inj_i.bit_a == 8'(R_B));
  assign hit_e_mid = live && sha_round_i && (ROUNDS == 2) && (inj_i.bit_a == 8'(R_F));
  assign hit_w     = live && sha_step_i && (inj_i.bit_a == 8'(LaneW));
  assign hit_w1    = live && sha_step_i && (ROUNDS == 2) && (inj_i.bit_a == 8'(LaneW1));
  assign fire      = hit_kec || hit_a || hit_e || hit_a_mid || hit_e_mid || hit_w || hit_w1;

  always_comb begin
    kec_state_o = kec_state_i;
    for (int unsigned i = 0; i < STATE_WORDS; i++) begin
      if (hit_kec && (inj_i.bit_a == 8'(i))) begin
        kec_state_o[i] = kec_state_i[i] ^ mask;
      end
    end
  end

  assign a_new_o  = hit_a ? (a_new_i ^ mask) : a_new_i;
  assign e_new_o  = hit_e ? (e_new_i ^ mask) : e_new_i;
  assign a_mid_o  = hit_a_mid ? (a_mid_i ^ mask) : a_mid_i;
  assign e_mid_o  = hit_e_mid ? (e_mid_i ^ mask) : e_mid_i;
  assign w_new_o  = hit_w ? (w_new_i ^ mask) : w_new_i;
  assign w_new1_o = hit_w1 ? (w_new1_i ^ mask) : w_new1_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q  <= 1'b0;
      fired_q <= 1'b0;
    end else begin
      done_q  <= inj_i.arm && (done_q || fire);
      fired_q <= fire;
    end
  end

  assign fired_o = fired_q;

endmodule
