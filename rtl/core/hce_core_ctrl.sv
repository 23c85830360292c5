// hce_core_ctrl: command queue and sequencer of the unified core.
// Function : holds one command beyond the running one and starts it as soon as the datapath
//            allows: a SHA-2 block loads W0..W15 (start cycle), forms h + K + W (one cycle) and
//            runs 64 or 80 rounds, ROUNDS per round cycle (ROM at mode base + ROUNDS x index);
//            its four chaining steps overlap the next block's load and pre-add cycles, so
//            back-to-back blocks take round cycles + 4 cycles. A Keccak block
//            absorbs and runs round 0 in its start cycle and rounds 1..23 after it (24 cycles
//            per block). CORE_INIT and CORE_CLEAR (of the halves in its lane mask) take one
//            cycle (a CORE_INIT with mid loads the midstate store instead of the IV or the
//            zero Keccak state; a CORE_CLEAR with mid keeps the store); CORE_DIGEST offers the
//            copy until the squeeze takes it. The constant ROM is
//            addressed one cycle ahead with the mode base plus the next round index. Parity
//            mismatches of the lanes that the running operation reads are reported per job
//            lane, with the lowest bank lane in error and whether two or more parity groups
//            failed; a half whose stored value was already reported is not reported again
//            until it is written. An aborted lane drops its chaining updates and parity
//            reports until its next CORE_INIT.
// Latency  : a command accepted in cycle t starts in cycle t+1 at the earliest; the parity
//            report is registered (one cycle after the read that found the error).
// Handshake: cmd valid/ready (ready while the queue slot is empty or is being started);
//            dig_valid_o held until dig_ready_i; bb_taken_o and par_err_o are pulses.
module hce_core_ctrl
  import hce_pkg::*;
  import hce_core_pkg::*;
#(
    parameter int unsigned ROUNDS = 1  // SHA-2 rounds per cycle, 1 or 2
) (
    input logic clk_i,  // eclk
    input logic rst_ni,  // eclk reset, active low
    // Command
    input logic cmd_valid_i,  // command offered
    output logic cmd_ready_o,  // command taken
    input hce_core_cmd_t cmd_i,  // op, lane mask, algorithm
    output logic busy_o,  // running or queued
    input logic [LANES-1:0] abort_i,  // lane's job ended: drop its updates
    // Block buffer
    output logic bb_taken_o,  // block captured
    // Digest copy
    output logic dig_valid_o,  // digest words valid
    input logic dig_ready_i,  // squeeze took the copy
    // Save/restore port qualification
    input logic st_wr_en_i,  // restore write
    input logic [1:0] st_chk_i,  // save check: [0] lanes 0..20, [1] lanes 21..24
    input logic kec_patch_i,  // a Keccak CORE_INIT patches the buffer from lanes 0..7
    output logic st_wr_sha_o,  // restore into H and a..h
    output logic st_wr_kec_o,  // restore into a lane
    // Parity
    input logic [STATE_WORDS-1:0][PAR_GROUPS-1:0] par_bad_i,  // bank parity mismatches
    input logic [STATE_WORDS-1:0][PAR_GROUPS-1:0] lane_we_i,  // bank halves written
    output logic [LANES-1:0] par_err_o,  // error seen, per job lane
    output logic [LANES-1:0][PAR_GROUPS-1:0] par_grp_o,  // halves in error
    output logic [LANES-1:0][STATE_IDX_W-1:0] par_lane_o,  // lowest bank lane in error
    output logic [LANES-1:0] par_multi_o,  // two or more groups in error
    // Datapath control
    output logic mode64_o,  // 64-bit SHA-2
    output logic keccak_o,  // Keccak mode
    output logic rom_en_o,  // constant ROM read
    output logic [ROM_ADDR_W-1:0] rom_addr_o,  // constant ROM address
    output hce_alg_e iv_alg_o,  // IV table algorithm
    output logic [LANES-1:0] clear_o,  // CORE_CLEAR: halves zeroed
    output logic [LANES-1:0] clear_mid_o,  // ... and the midstate store's (not with mid)
    output logic init_sha_o,  // SHA-2 CORE_INIT
    output logic init_kec_o,  // Keccak CORE_INIT
    output logic init_mid_o,  // CORE_INIT from the midstate store (SHA-2 or Keccak)
    output logic [LANES-1:0] init_half_o,  // halves loading the IV
    output logic sha_load_o,  // window <- block buffer
    output logic sha_step_o,  // window shift, hkw load
    output logic sha_round_o,  // compression round
    output logic hkw_from_h_o,  // pre-add takes h
    output logic chain_step_o,  // chaining step
    output logic [PAR_GROUPS-1:0] chain_upd_o,  // halves taking the update
    output logic chain_split_o,  // chaining carry split
    output logic kec_round_o,  // Keccak round
    output logic [BLK_WORDS-1:0] absorb_mask_o,  // lanes absorbing a word
    // Masked Keccak sequencing (hce_core_mctl; both high in an unmasked core): kec_go_i gates
    // a Keccak block or permutation start, and the round counter moves only with kec_adv_i
    // (in the start cycle too)
    input logic kec_go_i,  // a Keccak block or permutation may start
    input logic kec_adv_i,  // the Keccak round counter may advance
    output logic kec_hold_o,  // a Keccak block or permutation waits for kec_go_i alone
    output logic dead0_o  // lane 0's job has ended (aborted, until its next CORE_INIT)
);

  typedef enum logic [2:0] {
    PH_IDLE      = 3'd0,  // no round sequence running (a chaining update may be)
    PH_SHA_PRE   = 3'd1,  // h + K0 + W0 formed, window shifts
    PH_SHA_ROUND = 3'd2,  // SHA-2 round cnt_q - 1
    PH_KEC_ROUND = 3'd3,  // Keccak round cnt_q (round 0 runs in the start cycle)
    PH_DIGEST    = 3'd4   // digest copy offered to the squeeze
  } hce_core_phase_e;

  localparam logic [CNT_W-1:0] CNT_SHA256_LAST = CNT_W'(SHA256_ROUNDS / ROUNDS);
  localparam logic [CNT_W-1:0] CNT_SHA512_LAST = CNT_W'(SHA512_ROUNDS / ROUNDS);
  localparam logic [CNT_W-1:0] CNT_KECCAK_LAST = CNT_W'(KECCAK_ROUNDS - 1);
  localparam logic [CHAIN_CNT_W-1:0] CHAIN_LAST = CHAIN_CNT_W'(CHAIN_STEPS - 1);
  localparam logic [CHAIN_CNT_W-1:0] CHAIN_OVERLAP = CHAIN_CNT_W'(CHAIN_STEPS - 2);

  if ((ROUNDS != 1) && (ROUNDS != 2)) begin : gen_rounds_err
    $error("hce_core_ctrl: ROUNDS must be 1 or 2");
  end
  if ((SHA256_ROUNDS % ROUNDS != 0) || (SHA512_ROUNDS % ROUNDS != 0)) begin : gen_cnt_err
    $error("hce_core_ctrl: the round counts must be multiples of ROUNDS");
  end
  if (STATE_WORDS != BANK_ROWS * BANK_ROWS) begin : gen_rows_err
    $error("hce_core_ctrl: the parity group count assumes 5 x 5 bank lanes");
  end

  function automatic hce_core_mode_e mode_of_alg(hce_alg_e alg);
    if (alg_is_keccak(alg)) begin
      return MODE_KECCAK;
    end
    if (alg_is_sha256_family(alg)) begin
      return MODE_SHA256;
    end
    return MODE_SHA512;
  endfunction

  function automatic logic [ROM_ADDR_W-1:0] rom_base(hce_core_mode_e mode);
    unique case (mode)
      MODE_SHA512: return ROM_BASE_SHA512;
      MODE_KECCAK: return ROM_BASE_KECCAK;
      default:     return ROM_BASE_SHA256;
    endcase
  endfunction

  // Registers
  logic pend_valid_q;
  logic pend_valid_d;
  hce_core_cmd_t pend_q;
  hce_core_phase_e phase_q;
  hce_core_phase_e phase_d;
  logic [CNT_W-1:0] cnt_q;
  logic [CNT_W-1:0] cnt_d;
  hce_core_mode_e mode_q;
  hce_core_mode_e mode_d;
  hce_alg_e lane0_alg_q;  // lane 1 only ever runs SHA-224/256
  logic [BLK_WORDS-1:0] rate_mask_q;
  logic [LANES-1:0] blk_mask_q;
  logic [LANES-1:0] dead_q;  // lane aborted, until its next CORE_INIT
  logic [LANES-1:0] dead_d;
  logic chain_active_q;
  logic chain_active_d;
  logic [CHAIN_CNT_W-1:0] chain_cnt_q;
  logic [CHAIN_CNT_W-1:0] chain_cnt_d;
  logic [PAR_GROUPS-1:0] chain_upd_q;
  logic [PAR_GROUPS-1:0] chain_upd_d;
  logic chain_mode64_q;
  logic [LANES-1:0] chain_mask_q;
  logic [LANES-1:0] par_err_q;
  logic [LANES-1:0] par_err_d;
  logic [LANES-1:0][PAR_GROUPS-1:0] par_grp_q;
  logic [LANES-1:0][PAR_GROUPS-1:0] par_grp_d;
  logic [LANES-1:0][STATE_IDX_W-1:0] par_lane_q;
  logic [LANES-1:0][STATE_IDX_W-1:0] par_lane_d;
  logic [LANES-1:0] par_multi_q;
  logic [LANES-1:0] par_multi_d;
  logic [STATE_WORDS-1:0][PAR_GROUPS-1:0] par_seen_q;  // mismatch reported since last write
  logic [STATE_WORDS-1:0][PAR_GROUPS-1:0] par_seen_d;

  // Decode of the queued command
  hce_core_mode_e pend_mode;
  logic pend_kec;
  logic op_init;
  logic op_block;
  logic op_permute;
  logic op_digest;
  logic op_clear;
  logic main_idle;
  logic chain_idle;
  logic can_start;
  logic start;
  logic mode_fix;
  logic accept;
  logic kec_round0;
  logic kec_absorb;
  logic last_sha_round;
  logic chain_start;
  logic [LANES-1:0] lane_upd;
  logic kec_chk;
  logic dig_xfer;
  logic [STATE_WORDS-1:0] chk_lane;
  logic [STATE_WORDS-1:0][PAR_GROUPS-1:0] bad_grp;
  logic [PAR_GROUPS-1:0] err_half;
  logic [LANES-1:0][STATE_WORDS-1:0] job_bad;
  logic [LANES-1:0] job_multi;
  logic [LANES-1:0] rep_mask;

  // ---------------------------------------------------------------------------------------------
  // Command queue (one entry beyond the running command)
  // ---------------------------------------------------------------------------------------------
  assign cmd_ready_o = !pend_valid_q || start;
  assign accept = cmd_valid_i && cmd_ready_o;
  assign pend_valid_d = accept || (pend_valid_q && !start);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q <= 1'b0;
      pend_q <= '0;
    end else begin
      pend_valid_q <= pend_valid_d;
      if (accept) begin
        pend_q <= cmd_i;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Start decision
  // ---------------------------------------------------------------------------------------------
  // A lane-1 command is always SHA-224/256; otherwise lane 0's algorithm sets the mode.
  always_comb begin
    if (pend_q.op == CORE_INIT) begin
      pend_mode = mode_of_alg(pend_q.alg);
    end else if (pend_q.lane_mask[1]) begin
      pend_mode = MODE_SHA256;
    end else begin
      pend_mode = mode_of_alg(lane0_alg_q);
    end
  end

  assign pend_kec = (pend_mode == MODE_KECCAK);
  assign op_init = (pend_q.op == CORE_INIT);
  assign op_block = (pend_q.op == CORE_BLOCK);
  assign op_permute = (pend_q.op == CORE_PERMUTE);
  assign op_digest = (pend_q.op == CORE_DIGEST);
  assign op_clear = (pend_q.op == CORE_CLEAR);
  assign main_idle = (phase_q == PH_IDLE);
  assign chain_idle = !chain_active_q;

  // A SHA-2 block may load its window while the previous block's last two chaining steps run
  // (the window is free and the steps only touch a..h); its pre-add then takes g, which the
  // last step shifts into h. Keccak rounds need RC0 at the ROM output, which the ROM holds
  // only once the mode is Keccak (mode_fix spends one cycle when it is not).
  always_comb begin
    unique case (pend_q.op)
      CORE_BLOCK: begin
        if (pend_kec) begin
          can_start = main_idle && chain_idle && (mode_q == MODE_KECCAK) && kec_go_i;
        end else begin
          can_start = main_idle && (chain_idle || (chain_cnt_q >= CHAIN_OVERLAP));
        end
      end
      CORE_PERMUTE: begin
        can_start = main_idle && chain_idle && (!pend_kec || ((mode_q == MODE_KECCAK) && kec_go_i));
      end
      CORE_DIGEST: can_start = main_idle && (chain_idle || (chain_cnt_q == CHAIN_LAST));
      default:     can_start = main_idle && chain_idle;
    endcase
  end

  assign start = pend_valid_q && can_start;
  // Everything but kec_go_i allows the queued Keccak block or permutation to start.
  assign kec_hold_o = pend_valid_q && pend_kec && (op_block || op_permute) && main_idle &&
      chain_idle && (mode_q == MODE_KECCAK) && !kec_go_i;
  assign mode_fix = pend_valid_q && main_idle && chain_idle && pend_kec &&
      (mode_q != MODE_KECCAK) && (op_block || op_permute);

  // Start-cycle actions
  assign sha_load_o = start && op_block && !pend_kec;
  assign kec_round0 = start && (op_block || op_permute) && pend_kec;
  assign kec_absorb = start && op_block && pend_kec;
  assign init_sha_o = start && op_init && !alg_is_keccak(pend_q.alg);
  assign init_kec_o = start && op_init && alg_is_keccak(pend_q.alg);
  assign init_mid_o = start && op_init && pend_q.mid;
  assign init_half_o = alg_is_sha256_family(
      pend_q.alg
  ) ? pend_q.lane_mask : {LANES{pend_q.lane_mask[0]}};
  assign clear_o = (start && op_clear) ? pend_q.lane_mask : '0;
  // A CORE_CLEAR with mid keeps the midstate store (a CHAIN midstate kept for the next job).
  assign clear_mid_o = (start && op_clear && !pend_q.mid) ? pend_q.lane_mask : '0;
  assign bb_taken_o = sha_load_o || kec_absorb;
  assign iv_alg_o = pend_q.alg;

  // ---------------------------------------------------------------------------------------------
  // Phase and round counter
  // ---------------------------------------------------------------------------------------------
  assign last_sha_round = (phase_q == PH_SHA_ROUND) &&
      (cnt_q == ((mode_q == MODE_SHA512) ? CNT_SHA512_LAST : CNT_SHA256_LAST));

  always_comb begin
    phase_d = phase_q;
    cnt_d   = '0;
    unique case (phase_q)
      PH_IDLE: begin
        if (kec_round0) begin
          phase_d = PH_KEC_ROUND;
          cnt_d   = CNT_W'(kec_adv_i);
        end else if (sha_load_o) begin
          phase_d = PH_SHA_PRE;
        end else if (start && op_digest) begin
          phase_d = PH_DIGEST;
        end
      end
      PH_SHA_PRE: begin
        phase_d = PH_SHA_ROUND;
        cnt_d   = CNT_W'(1);
      end
      PH_SHA_ROUND: begin
        if (last_sha_round) begin
          phase_d = PH_IDLE;
        end else begin
          cnt_d = cnt_q + CNT_W'(1);
        end
      end
      PH_KEC_ROUND: begin
        if (!kec_adv_i) begin
          cnt_d = cnt_q;
        end else if (cnt_q == CNT_KECCAK_LAST) begin
          phase_d = PH_IDLE;
        end else begin
          cnt_d = cnt_q + CNT_W'(1);
        end
      end
      PH_DIGEST: begin
        if (dig_ready_i) begin
          phase_d = PH_IDLE;
        end
      end
      default: phase_d = PH_IDLE;
    endcase
  end

  // Every started command except CORE_CLEAR (and unknown opcodes) sets the datapath mode.
  always_comb begin
    mode_d = mode_q;
    if ((start && (op_init || op_block || op_permute || op_digest)) || mode_fix) begin
      mode_d = pend_mode;
    end
  end

  // The ROM output register holds the constant of the next cycle: K_cnt for the SHA-2 pre-add
  // (which works one round ahead) and RC_cnt for Keccak; while idle it holds entry 0 of the
  // mode, ready for a Keccak round 0 in a start cycle.
  // With two rounds per cycle a SHA-2 round cycle needs K_2c and K_2c+1: the ROM reads the even
  // address and the odd entry beside it.
  assign rom_en_o = 1'b1;
  if (ROUNDS == 2) begin : gen_rom_addr2
    assign rom_addr_o = rom_base(
        mode_d
    ) + ((mode_d == MODE_KECCAK) ? ROM_ADDR_W'(cnt_d) : ROM_ADDR_W'({cnt_d, 1'b0}));
  end else begin : gen_rom_addr1
    assign rom_addr_o = rom_base(mode_d) + ROM_ADDR_W'(cnt_d);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= PH_IDLE;
      cnt_q   <= '0;
      mode_q  <= MODE_SHA256;
    end else begin
      phase_q <= phase_d;
      cnt_q   <= cnt_d;
      mode_q  <= mode_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Lane 0 algorithm, Keccak rate, running block's lanes and aborts
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane0_alg_q <= ALG_SHA256;
      rate_mask_q <= '0;
    end else begin
      if (start && op_init && pend_q.lane_mask[0]) begin
        lane0_alg_q <= pend_q.alg;
      end
      if (init_kec_o) begin
        rate_mask_q <= keccak_rate_mask(pend_q.alg);
      end
    end
  end

  // An aborted lane's job has ended: every block until the lane's next CORE_INIT (one still
  // queued, or one already running up to its last round) drops that lane's chaining update,
  // and its parity errors are not reported, so a stale block of a dead job can neither change
  // H nor end the lane's next job. An abort in the start cycle of the lane's CORE_INIT belongs
  // to the job that the CORE_INIT starts and wins.
  always_comb begin
    dead_d = dead_q;
    if (start && op_init) begin
      dead_d = dead_q & ~pend_q.lane_mask;
    end
    dead_d = dead_d | abort_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blk_mask_q <= '0;
      dead_q <= '0;
    end else begin
      dead_q <= dead_d;
      if (sha_load_o) begin
        blk_mask_q <= pend_q.lane_mask;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Chaining update: four steps after the last round
  // ---------------------------------------------------------------------------------------------
  assign chain_start = last_sha_round;
  assign lane_upd = blk_mask_q & ~(dead_q | abort_i);
  assign dead0_o = dead_q[0] || abort_i[0];

  always_comb begin
    chain_active_d = chain_active_q;
    chain_cnt_d = chain_cnt_q;
    chain_upd_d = chain_upd_q;
    if (chain_start) begin
      chain_active_d = 1'b1;
      chain_cnt_d = '0;
      chain_upd_d = (mode_q == MODE_SHA512) ? {PAR_GROUPS{lane_upd[0]}} : lane_upd;
    end else if (chain_active_q) begin
      chain_active_d = (chain_cnt_q != CHAIN_LAST);
      chain_cnt_d = chain_cnt_q + CHAIN_CNT_W'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_active_q <= 1'b0;
      chain_cnt_q <= '0;
      chain_upd_q <= '0;
      chain_mode64_q <= 1'b0;
      chain_mask_q <= '0;
    end else begin
      chain_active_q <= chain_active_d;
      chain_cnt_q <= chain_cnt_d;
      chain_upd_q <= chain_upd_d;
      if (chain_start) begin
        chain_mode64_q <= (mode_q == MODE_SHA512);
        chain_mask_q   <= blk_mask_q;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Datapath controls
  // ---------------------------------------------------------------------------------------------
  assign mode64_o = (mode_q == MODE_SHA512);
  assign keccak_o = (mode_q == MODE_KECCAK);
  assign sha_step_o = (phase_q == PH_SHA_PRE) || (phase_q == PH_SHA_ROUND);
  assign sha_round_o = (phase_q == PH_SHA_ROUND);
  assign hkw_from_h_o = (phase_q == PH_SHA_PRE) && !chain_active_q;
  assign chain_step_o = chain_active_q;
  assign chain_upd_o = chain_upd_q;
  assign chain_split_o = !chain_mode64_q;
  assign kec_round_o = (phase_q == PH_KEC_ROUND) || kec_round0;
  assign absorb_mask_o = kec_absorb ? rate_mask_q : '0;
  assign dig_valid_o = (phase_q == PH_DIGEST);
  assign busy_o = pend_valid_q || !main_idle || chain_active_q;
  assign st_wr_sha_o = st_wr_en_i && (mode_q != MODE_KECCAK);
  assign st_wr_kec_o = st_wr_en_i && (mode_q == MODE_KECCAK);

  // ---------------------------------------------------------------------------------------------
  // Parity: lanes read this cycle, mapped to the job lanes
  // ---------------------------------------------------------------------------------------------
  assign kec_chk = kec_round_o;
  assign dig_xfer = dig_valid_o && dig_ready_i;

  // Each lane counts once per value: the schedule window shifts (every word is consumed as it
  // moves), a round consumes a..g (h was already taken into hkw as g), a pre-add consumes only
  // its h source, a chaining step all of a..h. Re-reading a held lane would report one upset
  // twice.
  always_comb begin
    for (int unsigned i = 0; i < STATE_WORDS; i++) begin
      chk_lane[i] = kec_chk;
      if (i < SCHED_WORDS) begin
        chk_lane[i] = chk_lane[i] || sha_step_o;
      end
      if ((i >= WORK_BASE) && (i < WORK_BASE + WORK_VARS)) begin
        chk_lane[i] = chk_lane[i] || chain_active_q;
      end
      if ((i >= WORK_BASE) && (i < R_H)) begin
        chk_lane[i] = chk_lane[i] || sha_round_o;
      end
      if ((i == R_H) && hkw_from_h_o) begin
        chk_lane[i] = 1'b1;
      end
      if ((i == R_G) && (phase_q == PH_SHA_PRE)) begin
        chk_lane[i] = 1'b1;
      end
      if (i < BLK_WORDS) begin
        chk_lane[i] = chk_lane[i] || (dig_xfer && keccak_o);
      end
      // A Keccak chain patch reads lanes 0..7 (the step output) in its CORE_INIT's start
      // cycle, which then overwrites them from the midstate store.
      if (i < H_WORDS) begin
        chk_lane[i] = chk_lane[i] || kec_patch_i;
      end
      // Save check of a Keccak state: every lane not read since its last write, once.
      if (keccak_o && st_chk_i[(i<BLK_WORDS)?0 : 1]) begin
        chk_lane[i] = 1'b1;
      end
    end
    for (int unsigned i = 0; i < STATE_WORDS; i++) begin
      bad_grp[i] = par_bad_i[i] & {PAR_GROUPS{chk_lane[i]}} & ~par_seen_q[i];
    end
  end

  // A held value may be read by two commands before the kill of its job reaches the core: a
  // Keccak digest copy or save check, then the next permutation's round 0 (which starts one
  // cycle after the copy, two cycles before abort_i). A half that a check found in error is
  // marked until its next write, and the mark masks its later mismatches, so one upset is
  // reported once while every fresh value, and every later upset of a clean held value, is
  // still checked. A write in the same cycle wins: the value stored is a new one. The mark
  // is set whatever the report mask says (a half is always written before a new job of its
  // lane reads it: CORE_INIT, block load or restore), and costs one AND on the report path.
  always_comb begin
    for (int unsigned i = 0; i < STATE_WORDS; i++) begin
      par_seen_d[i] = (par_seen_q[i] | bad_grp[i]) & ~lane_we_i[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      par_seen_q <= '0;
    end else begin
      par_seen_q <= par_seen_d;
    end
  end

  // Halves that belong to no running lane (never loaded since reset) and lanes whose job was
  // aborted are not reported.
  always_comb begin
    rep_mask = '0;
    if (keccak_o) begin
      rep_mask[0] = 1'b1;
    end else begin
      if (sha_step_o) begin
        rep_mask = rep_mask | blk_mask_q;
      end
      if (chain_active_q) begin
        rep_mask = rep_mask | chain_mask_q;
      end
    end
    rep_mask = rep_mask & ~dead_q;
  end

  // Groups of each job lane: in the SHA-224/256 mode lane l owns half l of every bank lane;
  // otherwise lane 0 owns both halves. A group is one half of one bank lane, so two or more
  // groups are both halves of a lane or errors in two bank lanes.
  always_comb begin
    for (int unsigned h = 0; h < PAR_GROUPS; h++) begin
      err_half[h] = 1'b0;
      for (int unsigned i = 0; i < STATE_WORDS; i++) begin
        err_half[h] = err_half[h] || bad_grp[i][h];
      end
    end
    job_bad   = '0;
    job_multi = '0;
    if (mode_q == MODE_SHA256) begin
      for (int unsigned l = 0; l < LANES; l++) begin
        for (int unsigned i = 0; i < STATE_WORDS; i++) begin
          job_bad[l][i] = bad_grp[i][l];
        end
        job_multi[l] = two_or_more(job_bad[l]);
      end
    end else begin
      for (int unsigned i = 0; i < STATE_WORDS; i++) begin
        job_bad[0][i] = |bad_grp[i];
        job_multi[0]  = job_multi[0] || (&bad_grp[i]);
      end
      job_multi[0] = job_multi[0] || two_or_more(job_bad[0]);
    end
  end

  always_comb begin
    par_err_d   = '0;
    par_grp_d   = '0;
    par_lane_d  = '0;
    par_multi_d = '0;
    for (int unsigned l = 0; l < LANES; l++) begin
      par_err_d[l] = (job_bad[l] != '0) && rep_mask[l];
      if (par_err_d[l]) begin
        par_lane_d[l]  = lowest_set(job_bad[l]);
        par_multi_d[l] = job_multi[l];
      end
    end
    if (mode_q == MODE_SHA256) begin
      for (int unsigned l = 0; l < LANES; l++) begin
        par_grp_d[l][l] = par_err_d[l];
      end
    end else if (par_err_d[0]) begin
      par_grp_d[0] = err_half;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      par_err_q   <= '0;
      par_grp_q   <= '0;
      par_lane_q  <= '0;
      par_multi_q <= '0;
    end else begin
      par_err_q   <= par_err_d;
      par_grp_q   <= par_grp_d;
      par_lane_q  <= par_lane_d;
      par_multi_q <= par_multi_d;
    end
  end

  assign par_err_o   = par_err_q;
  assign par_grp_o   = par_grp_q;
  assign par_lane_o  = par_lane_q;
  assign par_multi_o = par_multi_q;

endmodule
