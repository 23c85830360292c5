// hce_core_bank: the 25 x 64-bit state bank of the unified core with lane parity.
// Function : SHA-2 uses R0-R15 as the message-schedule window, R16-R23 as the working
//            variables a..h, R24 unused; Keccak uses all 25 lanes (lane x + 5y at index
//            x + 5y). Holds the registers, selects the next value of each half from the mutually
//            exclusive sources (CORE_CLEAR, CORE_INIT, block load, schedule shift, SHA-2 round,
//            chaining step, Keccak round, restore), keeps a parity bit per 32-bit half. Parity
//            is generated from the written value, except for a CORE_INIT with mid (the lanes it
//            loads take the midstate store's parity bits, so an upset of a stored midstate word
//            stays a mismatch); par_bad_o compares the stored parity with the stored data, so a
//            flop upset between write and read is seen when the lane is read. par_inj_i flips
//            stored bits bit_b (and bit_b ^ 32 when dbl) on the next write of lane bit_a after
//            arm rises, once per arm. lane_we_o names the halves written this cycle.
//            ROUNDS = 2: a schedule step shifts the window by two (R14, R15 <- the new words); a
//            round writes a, b from the two rounds' a, e, f from their e, and c, d, g, h from
//            a, b, e, f. The parity of a, b, e, f written by a round is taken one cycle later
//            from the stored half (no parity tree after the adders); while it is pending,
//            par_bad_o of that half is low (the window: doc/units/core.rst).
// Latency  : writes take effect at the next clock edge; lane_o and par_bad_o are from flops.
// Handshake: none; the controller guarantees that at most one source drives each lane.
module hce_core_bank
  import hce_pkg::*;
  import hce_core_pkg::*;
#(
    parameter int unsigned ROUNDS = 1  // SHA-2 rounds per cycle, 1 or 2
) (
    input logic clk_i,  // eclk
    input logic rst_ni,  // injection control only
    // Whole-bank operations
    input logic [LANES-1:0] clear_half_i,  // CORE_CLEAR: these halves of all lanes <- 0
    input logic init_kec_i,  // Keccak init: lanes <- 0 (with init_mid_i: the midstate)
    input logic init_mid_i,  // CORE_INIT from the midstate store
    input logic [STATE_WORDS-1:0][WORD_W-1:0] mid_i,  // midstate words (Keccak init)
    input logic [STATE_WORDS-1:0][PAR_GROUPS-1:0] mid_par_i,  // their stored parity bits
    input logic kec_round_i,  // lanes <- Keccak round
    input logic [STATE_WORDS-1:0][WORD_W-1:0] kec_state_i,  // Keccak round output
    // SHA-2 schedule window R0..R15
    input logic sha_load_i,  // R0..R15 <- W0..W15
    input logic [BLK_WORDS-1:0][WORD_W-1:0] bb_i,  // block-buffer words
    input logic sha_step_i,  // Ri <- Ri+1, R15 <- W new
    input logic [WORD_W-1:0] w_new_i,  // next schedule word
    input logic [WORD_W-1:0] w_new1_i,  // the word after it (ROUNDS = 2)
    // SHA-2 working variables R16..R23
    input logic init_sha_i,  // a..h <- IV
    input logic [LANES-1:0] init_half_i,  // halves that load the IV
    input logic [H_WORDS-1:0][WORD_W-1:0] iv_i,  // initial hash value
    input logic sha_round_i,  // a..h <- round
    input logic [WORD_W-1:0] a_new_i,  // round output a
    input logic [WORD_W-1:0] e_new_i,  // round output e
    input logic [WORD_W-1:0] a_mid_i,  // first round's a (ROUNDS = 2)
    input logic [WORD_W-1:0] e_mid_i,  // first round's e (ROUNDS = 2)
    input logic chain_step_i,  // a..h <- chaining step
    input logic [WORD_W-1:0] chain_a_i,  // chaining adder, a side
    input logic [WORD_W-1:0] chain_e_i,  // chaining adder, e side
    // Restore
    input logic st_wr_sha_i,  // R16 + idx <- data
    input logic st_wr_kec_i,  // R idx <- data
    input logic [STATE_IDX_W-1:0] st_wr_idx_i,  // word index
    input logic [LANES-1:0] st_wr_half_i,  // halves written
    input logic [WORD_W-1:0] st_wr_data_i,  // restore data
    // Parity error injection
    input hce_ecc_inj_t par_inj_i,  // lane, bit, double
    output logic par_inj_fired_o,  // the flip was stored (pulse, one cycle after the write)
    // Read side
    output logic [STATE_WORDS-1:0][WORD_W-1:0] lane_o,  // stored lanes
    output logic [STATE_WORDS-1:0][PAR_GROUPS-1:0] lane_we_o,  // halves written this cycle
    output logic [STATE_WORDS-1:0][PAR_GROUPS-1:0] par_bad_o  // parity mismatch per half
);

  logic [STATE_WORDS-1:0][WORD_W-1:0] lane_q;
  logic [STATE_WORDS-1:0][WORD_W-1:0] lane_d;
  logic [STATE_WORDS-1:0][PAR_GROUPS-1:0] lane_we;
  logic [STATE_WORDS-1:0][PAR_GROUPS-1:0] par_q;
  logic [STATE_WORDS-1:0][PAR_GROUPS-1:0] par_d;
  logic [STATE_WORDS-1:0][PAR_GROUPS-1:0] par_init;  // parity loaded with a midstate
  logic [STATE_WORDS-1:0] par_from_mid;
  logic [STATE_WORDS-1:0][WORD_W-1:0] lane_store;
  logic [STATE_WORDS-1:0] inj_hit;
  logic [WORD_W-1:0] inj_mask;
  logic inj_fire;
  logic inj_done_q;
  logic inj_done_d;
  // Pipelined parity (ROUNDS = 2): halves of a, b, e, f written by a round take their parity
  // from the stored value at the next edge. par_flip_q remembers an injected flip of such a
  // half: it is the half's mismatch while pending, and the parity taken undoes it.
  localparam bit PAR_PIPE = (ROUNDS == 2);
  logic [STATE_WORDS-1:0] rnd_pipe;  // lane written by the round adders, parity pipelined
  logic [STATE_WORDS-1:0][WORD_W-1:0] lane_pre;  // lane_d before the round source
  logic [STATE_WORDS-1:0][WORD_W-1:0] lane_gen;  // value the parity is generated from
  logic [STATE_WORDS-1:0][PAR_GROUPS-1:0] par_stored;  // parity of the stored halves
  logic [STATE_WORDS-1:0][PAR_GROUPS-1:0] par_pend_q;  // parity taken at the next edge
  logic [STATE_WORDS-1:0][PAR_GROUPS-1:0] par_pend_d;
  logic [STATE_WORDS-1:0][PAR_GROUPS-1:0] par_flip_q;  // injected flip of a pending half
  logic [STATE_WORDS-1:0][PAR_GROUPS-1:0] par_flip_d;

  if ((ROUNDS != 1) && (ROUNDS != 2)) begin : gen_rounds_err
    $error("hce_core_bank: ROUNDS must be 1 or 2");
  end
  if (ROUNDS == 1) begin : gen_unused_r2
    logic unused_round2;
    assign unused_round2 = ^{w_new1_i, a_mid_i, e_mid_i};
  end

  // Merges the written halves of data into old.
  function automatic logic [WORD_W-1:0] merge_halves(
      logic [WORD_W-1:0] old, logic [WORD_W-1:0] data, logic [LANES-1:0] half);
    logic [WORD_W-1:0] merged;
    for (int unsigned h = 0; h < LANES; h++) begin
      merged[h*HALF_W+:HALF_W] = half[h] ? data[h*HALF_W+:HALF_W] : old[h*HALF_W+:HALF_W];
    end
    return merged;
  endfunction

  // Whole-bank sources (every lane).
  always_comb begin
    for (int unsigned i = 0; i < STATE_WORDS; i++) begin
      lane_d[i]   = lane_q[i];
      lane_we[i]  = '0;
      lane_pre[i] = lane_q[i];
      rnd_pipe[i] = 1'b0;
      if (st_wr_kec_i && (st_wr_idx_i == STATE_IDX_W'(i))) begin
        lane_d[i]  = merge_halves(lane_q[i], st_wr_data_i, st_wr_half_i);
        lane_we[i] = st_wr_half_i;
      end
      if (init_kec_i) begin
        lane_d[i]  = init_mid_i ? mid_i[i] : '0;
        lane_we[i] = '1;
      end
      if (clear_half_i != '0) begin
        lane_d[i]  = merge_halves(lane_q[i], '0, clear_half_i);
        lane_we[i] = clear_half_i;
      end
      // SHA-2 schedule window: block load and shift.
      if (i < SCHED_WORDS) begin
        if (sha_load_i) begin
          lane_d[i]  = bb_i[i];
          lane_we[i] = '1;
        end
        if (sha_step_i) begin
          if (ROUNDS == 2) begin
            lane_d[i] = (i == SCHED_WORDS - 1) ? w_new1_i :
                (i == SCHED_WORDS - 2) ? w_new_i : lane_q[(i+2)%SCHED_WORDS];
          end else begin
            lane_d[i] = (i == SCHED_WORDS - 1) ? w_new_i : lane_q[i+1];
          end
          lane_we[i] = '1;
        end
      end
      // SHA-2 working variables: IV, restore, chaining step and round.
      if ((i >= WORK_BASE) && (i < WORK_BASE + WORK_VARS)) begin
        if (init_sha_i) begin
          lane_d[i]  = merge_halves(lane_q[i], iv_i[i-WORK_BASE], init_half_i);
          lane_we[i] = init_half_i;
        end
        if (st_wr_sha_i && (st_wr_idx_i == STATE_IDX_W'(i - WORK_BASE))) begin
          lane_d[i]  = merge_halves(lane_q[i], st_wr_data_i, st_wr_half_i);
          lane_we[i] = st_wr_half_i;
        end
        if (chain_step_i) begin
          lane_d[i]  = (i == R_A) ? chain_a_i : (i == R_E) ? chain_e_i : lane_q[i-1];
          lane_we[i] = '1;
        end
        lane_pre[i] = lane_d[i];
        if (sha_round_i) begin
          if (ROUNDS == 2) begin
            lane_d[i] = (i == R_A) ? a_new_i : (i == R_B) ? a_mid_i : (i == R_E) ? e_new_i :
                (i == R_F) ? e_mid_i : lane_q[i-2];
            rnd_pipe[i] = (i == R_A) || (i == R_B) || (i == R_E) || (i == R_F);
          end else begin
            lane_d[i] = (i == R_A) ? a_new_i : (i == R_E) ? e_new_i : lane_q[i-1];
          end
          lane_we[i] = '1;
        end
      end
      // Keccak round: last, so that its data reaches the flops through the fewest muxes.
      if (kec_round_i) begin
        lane_d[i]  = kec_state_i[i];
        lane_we[i] = '1;
      end
      // The parity of a pipelined half is generated from lane_pre, which holds no round
      // output: no timing path from the round adders into a parity tree.
      lane_gen[i] = lane_d[i];
      if (PAR_PIPE && ((i == R_A) || (i == R_B) || (i == R_E) || (i == R_F))) begin
        lane_gen[i] = kec_round_i ? kec_state_i[i] : lane_pre[i];
      end
    end
  end

  // Parity generated from the value written (before any injected flip); a CORE_INIT with mid
  // copies the midstate's stored parity instead (SHA-2: a..h from words 0..7 through the IV
  // path, Keccak: lane i from word i). The select is a control decode, off the round path.
  always_comb begin
    for (int unsigned i = 0; i < STATE_WORDS; i++) begin
      par_from_mid[i] = init_mid_i && init_kec_i;
      par_init[i] = mid_par_i[i];
      if ((i >= WORK_BASE) && (i < WORK_BASE + WORK_VARS)) begin
        if (init_mid_i && init_sha_i) begin
          par_from_mid[i] = 1'b1;
          par_init[i] = mid_par_i[i-WORK_BASE];
        end
      end
      for (int unsigned h = 0; h < PAR_GROUPS; h++) begin
        par_d[i][h] = par_from_mid[i] ? par_init[i][h] : (^lane_gen[i][h*HALF_W+:HALF_W]);
      end
    end
  end

  // Injection: flip data bits of lane bit_a on its next write after arm rises.
  always_comb begin
    inj_mask = '0;
    inj_mask[par_inj_i.bit_b[5:0]] = 1'b1;
    if (par_inj_i.dbl) begin
      inj_mask[par_inj_i.bit_b[5:0]^6'd32] = 1'b1;
    end
    for (int unsigned i = 0; i < STATE_WORDS; i++) begin
      inj_hit[i] = par_inj_i.arm && !inj_done_q && (par_inj_i.bit_a == 8'(i)) && (|lane_we[i]);
      lane_store[i] = inj_hit[i] ? (lane_d[i] ^ inj_mask) : lane_d[i];
    end
    inj_fire = |inj_hit;
  end

  assign inj_done_d = par_inj_i.arm && (inj_done_q || inj_fire);

  // A half written by a round is pending for one cycle; a half not written again takes the
  // parity of its stored value (with an injected flip undone) at the next edge.
  always_comb begin
    for (int unsigned i = 0; i < STATE_WORDS; i++) begin
      for (int unsigned h = 0; h < PAR_GROUPS; h++) begin
        par_stored[i][h] = ^lane_q[i][h*HALF_W+:HALF_W];
        par_pend_d[i][h] = PAR_PIPE && rnd_pipe[i] && lane_we[i][h];
        par_flip_d[i][h] = par_pend_d[i][h] && inj_hit[i] && (inj_mask[h*HALF_W+:HALF_W] != '0);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      par_pend_q <= '0;
      par_flip_q <= '0;
    end else begin
      par_pend_q <= par_pend_d;
      par_flip_q <= par_flip_d;
    end
  end

  logic inj_fired_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_done_q  <= 1'b0;
      inj_fired_q <= 1'b0;
    end else begin
      inj_done_q  <= inj_done_d;
      inj_fired_q <= inj_fire;
    end
  end

  assign par_inj_fired_o = inj_fired_q;

  // Lane registers (datapath: no reset) with one enable per 32-bit half.
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < STATE_WORDS; i++) begin
      for (int unsigned h = 0; h < PAR_GROUPS; h++) begin
        if (lane_we[i][h]) begin
          lane_q[i][h*HALF_W+:HALF_W] <= lane_store[i][h*HALF_W+:HALF_W];
          par_q[i][h] <= par_d[i][h];
        end else if (par_pend_q[i][h]) begin
          par_q[i][h] <= par_stored[i][h] ^ par_flip_q[i][h];
        end
      end
    end
  end

  // Parity check of every stored half; the controller decides which lanes count as read. A
  // pending half has no parity yet: its mismatch is its injected flip only (an upset in that
  // cycle is taken into the parity generated from the stored value, the window of the core
  // page). Every read of a pending half (the next round or chaining step) checks it in place,
  // so a half that moves on carries no flag.
  always_comb begin
    for (int unsigned i = 0; i < STATE_WORDS; i++) begin
      for (int unsigned h = 0; h < PAR_GROUPS; h++) begin
        par_bad_o[i][h] = par_pend_q[i][h] ? par_flip_q[i][h] : (par_stored[i][h] ^ par_q[i][h]);
      end
    end
  end

  assign lane_o = lane_q;
  assign lane_we_o = lane_we;

endmodule
