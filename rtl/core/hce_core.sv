// hce_core: unified SHA-2 / Keccak hash core (one per core cluster, eclk).
// Function : one 25 x 64-bit state bank with lane parity serves as the SHA-2 schedule window
//            and working variables and as the Keccak-f[1600] state. SHA-2 runs one round per
//            cycle, or two with SHA2_ROUNDS_PER_CYCLE = 2 (two SHA-224/256 lanes in lockstep in
//            the 32-bit mode), Keccak one round per cycle; one constant ROM serves both. A
//            21-word block buffer is filled by the padding unit while the current block runs.
//            CORE_DIGEST copies H0..H7 (SHA-2) or rate lanes 0..20 (Keccak) to the squeeze
//            unit; the save/restore port reads and writes H0..H7 or the 25 lanes while the core
//            is idle; a restore write with st_wr_mid_i also loads the midstate store (parity per
//            half, checked per job lane on mid_*_o), from which a CORE_INIT with mid starts H
//            and a..h or the 25 Keccak lanes in one cycle; for a lane whose bb_patch_i is
//            enabled a CORE_INIT first patches its block (SHA-224/256: its buffer half) from H
//            or Keccak state lanes 0..7 (direct chain feedback); MASKED_KECCAK adds share 1.
// Latency  : back to back CORE_BLOCK: SHA-512 84 cycles, SHA-224/256 68 cycles (both lanes;
//            two rounds per cycle: 44 and 36), Keccak 24 cycles per block; a SHA-2 block after
//            idle starts its rounds two cycles after its start, the chaining update follows.
//            st_rd_data_o one cycle after st_rd_en_i; the parity report one cycle after the
//            read; the midstate report is a registered level, valid one cycle after a write.
// Handshake: cmd and dig valid/ready; bb_wr has no ready (the padding unit writes the next
//            block only after bb_taken_o); abort_i, bb_taken_o, par_err_o are pulses.
module hce_core
  import hce_pkg::*;
  import hce_core_pkg::*;
#(
    parameter int unsigned SHA2_ROUNDS_PER_CYCLE = 1,  // 1 or 2 SHA-2 rounds per round cycle
    parameter bit          SILENT_INJ            = 0,  // silent-fault injection (option VERIFY)
    parameter bit          MASKED_KECCAK         = 0   // two-share Keccak (doc/units/masking)
) (
    input logic clk_i,  // eclk
    input logic rst_ni,  // eclk reset, active low
    // Command from the cluster controller
    input logic cmd_valid_i,  // command offered
    output logic cmd_ready_o,  // command accepted
    input hce_core_cmd_t cmd_i,  // op, lane mask, algorithm
    output logic busy_o,  // command running or queued
    input logic [LANES-1:0] abort_i,  // lane's job ended: drop its updates
    // Block buffer writes from the padding unit
    input logic bb_wr_valid_i,  // write one word
    input hce_bb_wr_t bb_wr_i,  // index, half mask, data
    output logic bb_taken_o,  // block captured (pulse)
    input hce_bb_patch_t [LANES-1:0] bb_patch_i,  // chain patch at the lane's CORE_INIT
    // Digest copy to the squeeze unit
    output logic dig_valid_o,  // digest words valid
    input logic dig_ready_i,  // squeeze took the copy
    output logic [BLK_WORDS-1:0][WORD_W-1:0] dig_words_o,  // H0..H7 or lanes 0..20
    // Save/restore port (core idle only)
    input logic st_rd_en_i,  // read one word
    input logic [STATE_IDX_W-1:0] st_rd_idx_i,  // word index (block buffer: word or pair)
    input logic st_rd_bb_i,  // read the block buffer instead of the state
    input logic [LANE_ID_W-1:0] st_rd_half_i,  // block-buffer pair read: the 32-bit half
    output logic [WORD_W-1:0] st_rd_data_o,  // word, one cycle later
    input logic [1:0] st_chk_i,  // Keccak save check: [0] lanes 0..20, [1] lanes 21..24
    input logic st_wr_en_i,  // write one word
    input logic [STATE_IDX_W-1:0] st_wr_idx_i,  // word index
    input logic [LANES-1:0] st_wr_half_mask_i,  // 32-bit halves written
    input logic [WORD_W-1:0] st_wr_data_i,  // word
    input logic st_wr_mid_i,  // write the midstate store too (SHA-2 and Keccak)
    // State-bank parity
    output logic [LANES-1:0] par_err_o,  // error seen (pulse)
    output logic [LANES-1:0][PAR_GROUPS-1:0] par_grp_o,  // halves in error
    output logic [LANES-1:0][STATE_IDX_W-1:0] par_lane_o,  // lowest bank lane in error
    output logic [LANES-1:0] par_multi_o,  // two or more groups in error
    input hce_ecc_inj_t par_inj_i,  // error injection
    output logic par_inj_fired_o,  // the injection was applied (pulse)
    // Midstate parity (registered levels, per job lane)
    output logic [LANES-1:0] mid_bad_o,  // a group of the lane's midstate in error
    output logic [LANES-1:0] mid_multi_o,  // two or more groups
    output logic [LANES-1:0][PAR_GROUPS-1:0] mid_grp_o,  // halves in error
    output logic [LANES-1:0][STATE_IDX_W-1:0] mid_word_o,  // lowest word in error
    input hce_ecc_inj_t mid_inj_i,  // midstate error injection
    output logic mid_inj_fired_o,  // the injection was applied (pulse)
    // Silent state-bank fault (SILENT_INJ): data and parity flipped together; its firing is
    // reported on par_inj_fired_o
    input hce_ecc_inj_t sinj_i,
    // Masked Keccak (MASKED_KECCAK = 1; unused inputs and zero outputs otherwise)
    input logic cmd_masked_i,  // the command's job is masked (read with a Keccak CORE_INIT)
    input logic [WORD_W-1:0] bb_wr_data1_i,  // block-buffer word, share 1 (with bb_wr_i)
    input logic seed_valid_i,  // PRNG seed word offered
    output logic seed_ready_o,  // PRNG seed word taken
    input logic [WORD_W-1:0] seed_i,  // PRNG seed word
    output logic seed_req_o,  // the PRNG wants a seed (level)
    output logic seed_rep_o,  // a seed word equal to the one before (pulse)
    input logic [15:0] reseed_perms_i,  // masked permutations per seed, 0: never reseed
    output logic rnd_wait_o,  // a masked round or start waits for the PRNG (per cycle)
    input hce_ecc_inj_t shr_inj_i,  // share-bank parity injection
    output logic shr_inj_fired_o,  // the injection was applied (pulse)
    output logic [BLK_WORDS-1:0][WORD_W-1:0] dig_shr1_o  // digest copy, share 1 (masked job)
);

  // The lane map and the save/restore index assume the package widths below.
  if (WORD_W != 64) begin : gen_word_err
    $error("hce_core: the state bank lanes are 64 bits (Keccak-f[1600])");
  end
  if ((BLK_WORDS > SCHED_WORDS + WORK_VARS) || (BLK_WORDS < SCHED_WORDS)) begin : gen_blk_err
    $error("hce_core: the block buffer must cover W0..W15 and fit in R0..R23");
  end
  if ((SHA2_ROUNDS_PER_CYCLE != 1) && (SHA2_ROUNDS_PER_CYCLE != 2)) begin : gen_rpc_err
    $error("hce_core: SHA2_ROUNDS_PER_CYCLE must be 1 or 2");
  end
  if (STATE_WORDS > (1 << STATE_IDX_W)) begin : gen_idx_err
    $error("hce_core: STATE_IDX_W cannot address every state lane");
  end

  // Controller outputs
  logic ctrl_mode64;
  logic ctrl_keccak;
  logic ctrl_rom_en;
  logic [ROM_ADDR_W-1:0] ctrl_rom_addr;
  hce_alg_e ctrl_iv_alg;
  logic [LANES-1:0] ctrl_clear;
  logic [LANES-1:0] ctrl_clear_mid;
  logic ctrl_init_sha;
  logic ctrl_init_kec;
  logic ctrl_init_mid;
  logic [LANES-1:0] ctrl_init_half;
  logic ctrl_sha_load;
  logic ctrl_sha_step;
  logic ctrl_sha_round;
  logic ctrl_hkw_from_h;
  logic ctrl_chain_step;
  logic [PAR_GROUPS-1:0] ctrl_chain_upd;
  logic ctrl_chain_split;
  logic ctrl_kec_round;
  logic [BLK_WORDS-1:0] ctrl_absorb_mask;
  logic ctrl_st_wr_sha;
  logic ctrl_st_wr_kec;

  // Datapath
  logic [WORD_W-1:0] rom_data;
  logic [WORD_W-1:0] rom_data1;
  logic [WORD_W-1:0] round_bank_a_mid;
  logic [WORD_W-1:0] round_bank_e_mid;
  logic [WORD_W-1:0] sched_bank_w_new1;
  logic [WORD_W-1:0] sched_round_hkw1;
  logic [H_WORDS-1:0][WORD_W-1:0] rom_iv;
  logic [BLK_WORDS-1:0][WORD_W-1:0] bbuf_words;
  logic [STATE_WORDS-1:0][WORD_W-1:0] bank_lane;
  logic [STATE_WORDS-1:0][PAR_GROUPS-1:0] bank_ctrl_par_bad;
  logic [STATE_WORDS-1:0][PAR_GROUPS-1:0] bank_ctrl_lane_we;
  logic [STATE_WORDS-1:0][WORD_W-1:0] keccak_bank_state;
  logic [WORK_VARS-2:0][WORD_W-1:0] work_var;
  logic [WORD_W-1:0] round_bank_a;
  logic [WORD_W-1:0] round_bank_e;
  logic [WORD_W-1:0] sched_bank_w_new;
  logic [WORD_W-1:0] sched_round_hkw;
  logic [WORD_W-1:0] hreg_bank_chain_a;
  logic [WORD_W-1:0] hreg_bank_chain_e;
  logic [H_WORDS-1:0][WORD_W-1:0] hreg_h;
  logic [H_WORDS-1:0][WORD_W-1:0] hreg_bank_init;
  logic [STATE_WORDS-1:0][WORD_W-1:0] mid_words;
  logic [STATE_WORDS-1:0][PAR_GROUPS-1:0] mid_bank_par;
  logic [WORD_W-1:0] st_rd_data_d;
  logic [WORD_W-1:0] st_rd_data_q;
  logic [LANES-1:0] bbuf_patch_we;
  hce_core_mode_e patch_mode;
  logic ctrl_kec_patch;

  // Masked Keccak (driven by gen_masked; constants without MASKED_KECCAK)
  logic msk_kec_go;
  logic msk_kec_adv;
  logic ctrl_kec_hold;
  logic ctrl_dead0;
  logic [STATE_WORDS-1:0][WORD_W-1:0] shr_lane;  // share 1 (zero outside a masked job)
  logic bank_kec_we;
  logic [STATE_WORDS-1:0][WORD_W-1:0] bank_kec_state;
  logic [STATE_WORDS-1:0][PAR_GROUPS-1:0] ctrl_par_bad;
  logic [STATE_WORDS-1:0][PAR_GROUPS-1:0] ctrl_lane_we;

  hce_core_ctrl #(
      .ROUNDS(SHA2_ROUNDS_PER_CYCLE)
  ) u_ctrl (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cmd_valid_i  (cmd_valid_i),
      .cmd_ready_o  (cmd_ready_o),
      .cmd_i        (cmd_i),
      .busy_o       (busy_o),
      .abort_i      (abort_i),
      .bb_taken_o   (bb_taken_o),
      .dig_valid_o  (dig_valid_o),
      .dig_ready_i  (dig_ready_i),
      .st_wr_en_i   (st_wr_en_i),
      .st_chk_i     (st_chk_i),
      .kec_patch_i  (ctrl_kec_patch),
      .st_wr_sha_o  (ctrl_st_wr_sha),
      .st_wr_kec_o  (ctrl_st_wr_kec),
      .par_bad_i    (ctrl_par_bad),
      .lane_we_i    (ctrl_lane_we),
      .par_err_o    (par_err_o),
      .par_grp_o    (par_grp_o),
      .par_lane_o   (par_lane_o),
      .par_multi_o  (par_multi_o),
      .mode64_o     (ctrl_mode64),
      .keccak_o     (ctrl_keccak),
      .rom_en_o     (ctrl_rom_en),
      .rom_addr_o   (ctrl_rom_addr),
      .iv_alg_o     (ctrl_iv_alg),
      .clear_o      (ctrl_clear),
      .clear_mid_o  (ctrl_clear_mid),
      .init_sha_o   (ctrl_init_sha),
      .init_kec_o   (ctrl_init_kec),
      .init_mid_o   (ctrl_init_mid),
      .init_half_o  (ctrl_init_half),
      .sha_load_o   (ctrl_sha_load),
      .sha_step_o   (ctrl_sha_step),
      .sha_round_o  (ctrl_sha_round),
      .hkw_from_h_o (ctrl_hkw_from_h),
      .chain_step_o (ctrl_chain_step),
      .chain_upd_o  (ctrl_chain_upd),
      .chain_split_o(ctrl_chain_split),
      .kec_round_o  (ctrl_kec_round),
      .absorb_mask_o(ctrl_absorb_mask),
      .kec_go_i     (msk_kec_go),
      .kec_adv_i    (msk_kec_adv),
      .kec_hold_o   (ctrl_kec_hold),
      .dead0_o      (ctrl_dead0)
  );

  hce_core_rom #(
      .ROUNDS(SHA2_ROUNDS_PER_CYCLE)
  ) u_rom (
      .clk_i      (clk_i),
      .rom_en_i   (ctrl_rom_en),
      .rom_addr_i (ctrl_rom_addr),
      .rom_data_o (rom_data),
      .rom_data1_o(rom_data1),
      .iv_alg_i   (ctrl_iv_alg),
      .iv_o       (rom_iv)
  );

  // Chain patch at a lane's CORE_INIT while its patch is enabled (with mid, or without it at a
  // step whose midstate is reloaded from the context store: the restore writes H and the state
  // only after the CORE_INIT ran). It reads H or the Keccak state lanes before the CORE_INIT
  // overwrites them (the chaining update of the lane's previous block is complete: a CORE_INIT
  // starts only with the update idle). In the 64-bit and Keccak modes lane 0's patch covers
  // the whole buffer.
  assign patch_mode = alg_is_keccak(
      ctrl_iv_alg
  ) ? MODE_KECCAK : (alg_is_sha256_family(
      ctrl_iv_alg
  ) ? MODE_SHA256 : MODE_SHA512);
  for (genvar l = 0; l < LANES; l++) begin : gen_patch
    assign bbuf_patch_we[l] = (ctrl_init_sha || ctrl_init_kec) && ctrl_init_half[l] &&
        bb_patch_i[l].en && ((l == 0) || (patch_mode == MODE_SHA256));
  end
  assign ctrl_kec_patch = ctrl_init_kec && bbuf_patch_we[0];

  hce_core_bbuf u_bbuf (
      .clk_i       (clk_i),
      .wr_valid_i  (bb_wr_valid_i),
      .wr_i        (bb_wr_i),
      .clear_half_i(ctrl_clear),
      .patch_we_i  (bbuf_patch_we),
      .patch_mode_i(patch_mode),
      .patch_i     (bb_patch_i),
      .h_i         (hreg_h),
      .kec_i       (bank_lane[H_WORDS-1:0]),
      .words_o     (bbuf_words)
  );

  assign work_var = bank_lane[WORK_BASE+:WORK_VARS-1];

  hce_sha2_sched #(
      .ROUNDS(SHA2_ROUNDS_PER_CYCLE)
  ) u_sha2_sched (
      .clk_i       (clk_i),
      .mode64_i    (ctrl_mode64),
      .w0_i        (bank_lane[0]),
      .w1_i        (bank_lane[1]),
      .w9_i        (bank_lane[9]),
      .w14_i       (bank_lane[14]),
      .w_new_o     (sched_bank_w_new),
      .w2_i        (bank_lane[2]),
      .w10_i       (bank_lane[10]),
      .w15_i       (bank_lane[15]),
      .w_new1_o    (sched_bank_w_new1),
      .rom_k_i     (rom_data),
      .var_g_i     (bank_lane[R_G]),
      .var_h_i     (bank_lane[R_H]),
      .rom_k1_i    (rom_data1),
      .var_e_i     (bank_lane[R_E]),
      .var_f_i     (bank_lane[R_F]),
      .hkw_from_h_i(ctrl_hkw_from_h),
      .shift2_i    (ctrl_sha_round),
      .hkw_en_i    (ctrl_sha_step),
      .hkw_clr_i   (ctrl_clear),
      .hkw_o       (sched_round_hkw),
      .hkw1_o      (sched_round_hkw1)
  );

  hce_sha2_round #(
      .ROUNDS(SHA2_ROUNDS_PER_CYCLE)
  ) u_sha2_round (
      .mode64_i(ctrl_mode64),
      .work_i  (work_var),
      .hkw_i   (sched_round_hkw),
      .hkw1_i  (sched_round_hkw1),
      .a1_o    (round_bank_a_mid),
      .e1_o    (round_bank_e_mid),
      .a_o     (round_bank_a),
      .e_o     (round_bank_e)
  );

  hce_keccak_round u_keccak_round (
      .state_i      (bank_lane),
      .absorb_mask_i(ctrl_absorb_mask),
      .absorb_i     (bbuf_words),
      .rc_i         (rom_data),
      .state_o      (keccak_bank_state)
  );

  hce_core_hreg u_hreg (
      .clk_i        (clk_i),
      .chain_step_i (ctrl_chain_step),
      .chain_upd_i  (ctrl_chain_upd),
      .chain_split_i(ctrl_chain_split),
      .var_d_i      (bank_lane[R_D]),
      .var_h_i      (bank_lane[R_H]),
      .chain_a_o    (hreg_bank_chain_a),
      .chain_e_o    (hreg_bank_chain_e),
      .init_i       (ctrl_init_sha),
      .init_mid_i   (ctrl_init_mid),
      .init_half_i  (ctrl_init_half),
      .iv_i         (rom_iv),
      .mid_i        (mid_words[H_WORDS-1:0]),
      .init_o       (hreg_bank_init),
      .st_wr_i      (ctrl_st_wr_sha),
      .st_wr_idx_i  (st_wr_idx_i),
      .st_wr_half_i (st_wr_half_mask_i),
      .st_wr_data_i (st_wr_data_i),
      .clear_half_i (ctrl_clear),
      .h_o          (hreg_h)
  );

  // Silent-fault injection: the round outputs on their way to the bank. Without SILENT_INJ
  // the values pass straight through and sinj_i is unused.
  logic [STATE_WORDS-1:0][WORD_W-1:0] sinj_bank_kec_state;
  logic [WORD_W-1:0] sinj_bank_a;
  logic [WORD_W-1:0] sinj_bank_e;
  logic [WORD_W-1:0] sinj_bank_a_mid;
  logic [WORD_W-1:0] sinj_bank_e_mid;
  logic [WORD_W-1:0] sinj_bank_w_new;
  logic [WORD_W-1:0] sinj_bank_w_new1;
  logic bank_inj_fired;
  logic sinj_fired;

  if (SILENT_INJ) begin : gen_sinj
    hce_core_sinj #(
        .ROUNDS(SHA2_ROUNDS_PER_CYCLE)
    ) u_sinj (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .inj_i      (sinj_i),
        .fired_o    (sinj_fired),
        .kec_round_i(ctrl_kec_round),
        .sha_round_i(ctrl_sha_round),
        .sha_step_i (ctrl_sha_step),
        .kec_state_i(keccak_bank_state),
        .a_new_i    (round_bank_a),
        .e_new_i    (round_bank_e),
        .a_mid_i    (round_bank_a_mid),
        .e_mid_i    (round_bank_e_mid),
        .w_new_i    (sched_bank_w_new),
        .w_new1_i   (sched_bank_w_new1),
        .kec_state_o(sinj_bank_kec_state),
        .a_new_o    (sinj_bank_a),
        .e_new_o    (sinj_bank_e),
        .a_mid_o    (sinj_bank_a_mid),
        .e_mid_o    (sinj_bank_e_mid),
        .w_new_o    (sinj_bank_w_new),
        .w_new1_o   (sinj_bank_w_new1)
    );
  end else begin : gen_no_sinj
    logic unused_sinj;
    assign unused_sinj         = ^sinj_i;
    assign sinj_fired          = 1'b0;
    assign sinj_bank_kec_state = keccak_bank_state;
    assign sinj_bank_a         = round_bank_a;
    assign sinj_bank_e         = round_bank_e;
    assign sinj_bank_a_mid     = round_bank_a_mid;
    assign sinj_bank_e_mid     = round_bank_e_mid;
    assign sinj_bank_w_new     = sched_bank_w_new;
    assign sinj_bank_w_new1    = sched_bank_w_new1;
  end

  assign par_inj_fired_o = bank_inj_fired || sinj_fired;

  hce_core_bank #(
      .ROUNDS(SHA2_ROUNDS_PER_CYCLE)
  ) u_bank (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_half_i   (ctrl_clear),
      .init_kec_i     (ctrl_init_kec),
      .init_mid_i     (ctrl_init_mid),
      .mid_i          (mid_words),
      .mid_par_i      (mid_bank_par),
      .kec_round_i    (bank_kec_we),
      .kec_state_i    (bank_kec_state),
      .sha_load_i     (ctrl_sha_load),
      .bb_i           (bbuf_words),
      .sha_step_i     (ctrl_sha_step),
      .w_new_i        (sinj_bank_w_new),
      .w_new1_i       (sinj_bank_w_new1),
      .init_sha_i     (ctrl_init_sha),
      .init_half_i    (ctrl_init_half),
      .iv_i           (hreg_bank_init),
      .sha_round_i    (ctrl_sha_round),
      .a_new_i        (sinj_bank_a),
      .e_new_i        (sinj_bank_e),
      .a_mid_i        (sinj_bank_a_mid),
      .e_mid_i        (sinj_bank_e_mid),
      .chain_step_i   (ctrl_chain_step),
      .chain_a_i      (hreg_bank_chain_a),
      .chain_e_i      (hreg_bank_chain_e),
      .st_wr_sha_i    (ctrl_st_wr_sha),
      .st_wr_kec_i    (ctrl_st_wr_kec),
      .st_wr_idx_i    (st_wr_idx_i),
      .st_wr_half_i   (st_wr_half_mask_i),
      .st_wr_data_i   (st_wr_data_i),
      .par_inj_i      (par_inj_i),
      .par_inj_fired_o(bank_inj_fired),
      .lane_o         (bank_lane),
      .lane_we_o      (bank_ctrl_lane_we),
      .par_bad_o      (bank_ctrl_par_bad)
  );

  // Midstate store: written with the restore port when st_wr_mid_i is set (the core is idle).
  hce_core_mid u_mid (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .wr_i        (st_wr_en_i && st_wr_mid_i),
      .wr_idx_i    (st_wr_idx_i),
      .wr_half_i   (st_wr_half_mask_i),
      .wr_data_i   (st_wr_data_i),
      .mode64_i    (ctrl_mode64),
      .keccak_i    (ctrl_keccak),
      .clear_half_i(ctrl_clear_mid),
      .words_o     (mid_words),
      .par_o       (mid_bank_par),
      .bad_o       (mid_bad_o),
      .multi_o     (mid_multi_o),
      .grp_o       (mid_grp_o),
      .word_o      (mid_word_o),
      .inj_i       (mid_inj_i),
      .inj_fired_o (mid_inj_fired_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Masked Keccak: share bank 1, block-buffer share 1, the two-share round, the PRNG and the
  // masked sequencing. Share 0 is u_bank. Share 1 is cleared by CORE_INIT, CORE_CLEAR and every
  // restore write (a restore loads the state into share 0); it joins share 0 only on the
  // digest copy and the save read of a masked job (shr_lane is zero otherwise).
  // ---------------------------------------------------------------------------------------------
  if (MASKED_KECCAK) begin : gen_masked
    logic msk_job;
    logic msk_bank_we;
    logic [STATE_WORDS-1:0][WORD_W-1:0] msk_bank_state;
    logic [STATE_WORDS-1:0][PAR_GROUPS-1:0] shr_par_bad;
    logic [STATE_WORDS-1:0][PAR_GROUPS-1:0] shr_lane_we;
    logic [BLK_WORDS-1:0][WORD_W-1:0] bbuf1_words;
    logic [STATE_WORDS-1:0][WORD_W-1:0] bank1_lane;
    logic [STATE_WORDS-1:0][WORD_W-1:0] bank1_state;
    logic [STATE_WORDS*WORD_W-1:0] prng_rnd;
    hce_bb_wr_t bb1_wr;
    logic prng_ready;
    logic prng_start_ok;
    logic mctl_take;
    logic mctl_perm_start;
    logic mctl_perm_busy;
    logic mctl_lin;
    logic mctl_dom_en;
    logic mctl_last;

    assign bb1_wr.idx = bb_wr_i.idx;
    assign bb1_wr.half_mask = bb_wr_i.half_mask;
    assign bb1_wr.data = bb_wr_data1_i;

    hce_core_bbuf u_bbuf1 (
        .clk_i       (clk_i),
        .wr_valid_i  (bb_wr_valid_i),
        .wr_i        (bb1_wr),
        .clear_half_i(ctrl_clear),
        .patch_we_i  ('0),
        .patch_mode_i(patch_mode),
        .patch_i     ('0),
        .h_i         ('0),
        .kec_i       ('0),
        .words_o     (bbuf1_words)
    );

    hce_core_mctl u_mctl (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .cmd_accept_i  (cmd_valid_i && cmd_ready_o),
        .cmd_masked_i  (cmd_masked_i),
        .init_kec_i    (ctrl_init_kec),
        .init_sha_i    (ctrl_init_sha),
        .job_masked_o  (msk_job),
        .kec_round_i   (ctrl_kec_round),
        .kec_hold_i    (ctrl_kec_hold),
        .drop_i        (ctrl_dead0),
        .kec_adv_o     (msk_kec_adv),
        .kec_go_o      (msk_kec_go),
        .rnd_ready_i   (prng_ready),
        .rnd_start_ok_i(prng_start_ok),
        .rnd_take_o    (mctl_take),
        .perm_start_o  (mctl_perm_start),
        .perm_busy_o   (mctl_perm_busy),
        .rnd_wait_o    (rnd_wait_o),
        .lin_o         (mctl_lin),
        .dom_en_o      (mctl_dom_en),
        .last_o        (mctl_last),
        .bank_we_o     (msk_bank_we)
    );

    hce_prng #(
        .OUT_W(STATE_WORDS * WORD_W)
    ) u_prng (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .seed_valid_i  (seed_valid_i),
        .seed_ready_o  (seed_ready_o),
        .seed_i        (seed_i),
        .seed_req_o    (seed_req_o),
        .seed_rep_o    (seed_rep_o),
        .reseed_perms_i(reseed_perms_i),
        .perm_start_i  (mctl_perm_start),
        .busy_i        (mctl_perm_busy),
        .rnd_ready_o   (prng_ready),
        .start_ok_o    (prng_start_ok),
        .rnd_take_i    (mctl_take),
        .rnd_o         (prng_rnd)
    );

    hce_keccak_round_masked u_keccak_round_masked (
        .clk_i        (clk_i),
        .lin_i        (mctl_lin),
        .dom_en_i     (mctl_dom_en),
        .last_i       (mctl_last),
        .state0_i     (bank_lane),
        .state1_i     (bank1_lane),
        .absorb_mask_i(ctrl_absorb_mask),
        .absorb0_i    (bbuf_words),
        .absorb1_i    (bbuf1_words),
        .rnd_i        (prng_rnd),
        .rc_i         (rom_data),
        .state0_o     (msk_bank_state),
        .state1_o     (bank1_state)
    );

    // Share 1: only the Keccak init (zero), restore (zero), clear and masked-round sources.
    hce_core_bank #(
        .ROUNDS(SHA2_ROUNDS_PER_CYCLE)
    ) u_bank1 (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .clear_half_i   (ctrl_clear),
        .init_kec_i     (ctrl_init_kec),
        .init_mid_i     (1'b0),
        .mid_i          ('0),
        .mid_par_i      ('0),
        .kec_round_i    (msk_job && msk_bank_we),
        .kec_state_i    (bank1_state),
        .sha_load_i     (1'b0),
        .bb_i           ('0),
        .sha_step_i     (1'b0),
        .w_new_i        ('0),
        .w_new1_i       ('0),
        .init_sha_i     (1'b0),
        .init_half_i    ('0),
        .iv_i           ('0),
        .sha_round_i    (1'b0),
        .a_new_i        ('0),
        .e_new_i        ('0),
        .a_mid_i        ('0),
        .e_mid_i        ('0),
        .chain_step_i   (1'b0),
        .chain_a_i      ('0),
        .chain_e_i      ('0),
        .st_wr_sha_i    (1'b0),
        .st_wr_kec_i    (ctrl_st_wr_kec),
        .st_wr_idx_i    (st_wr_idx_i),
        .st_wr_half_i   (st_wr_half_mask_i),
        .st_wr_data_i   ('0),
        .par_inj_i      (shr_inj_i),
        .par_inj_fired_o(shr_inj_fired_o),
        .lane_o         (bank1_lane),
        .lane_we_o      (shr_lane_we),
        .par_bad_o      (shr_par_bad)
    );

    // Share 1 counts in the parity report only in a masked job (its lanes are not read
    // otherwise); both banks are written in the same cycles there.
    assign shr_lane = msk_job ? bank1_lane : '0;
    assign bank_kec_we = msk_job ? msk_bank_we : ctrl_kec_round;
    assign bank_kec_state = msk_job ? msk_bank_state : sinj_bank_kec_state;
    assign ctrl_par_bad = bank_ctrl_par_bad | (msk_job ? shr_par_bad : '0);
    assign ctrl_lane_we = bank_ctrl_lane_we | (msk_job ? shr_lane_we : '0);
  end else begin : gen_plain
    logic unused_masked;
    assign unused_masked = ^{cmd_masked_i, bb_wr_data1_i, seed_valid_i, seed_i, reseed_perms_i,
                             shr_inj_i, ctrl_kec_hold, ctrl_dead0};
    assign msk_kec_go = 1'b1;
    assign msk_kec_adv = 1'b1;
    assign shr_lane = '0;
    assign bank_kec_we = ctrl_kec_round;
    assign bank_kec_state = sinj_bank_kec_state;
    assign ctrl_par_bad = bank_ctrl_par_bad;
    assign ctrl_lane_we = bank_ctrl_lane_we;
    assign seed_ready_o = 1'b0;
    assign seed_req_o = 1'b0;
    assign seed_rep_o = 1'b0;
    assign rnd_wait_o = 1'b0;
    assign shr_inj_fired_o = 1'b0;
  end

  // Digest copy: SHA-2 H0..H7 (words 8..20 zero), Keccak rate lanes 0..20. The squeeze unit
  // registers the copy, so this mux ends in a flop at the unit boundary.
  always_comb begin
    for (int unsigned i = 0; i < BLK_WORDS; i++) begin
      dig_words_o[i] = ctrl_keccak ? bank_lane[i] : '0;
      dig_shr1_o[i]  = ctrl_keccak ? shr_lane[i] : '0;
      if (i < H_WORDS) begin
        if (!ctrl_keccak) begin
          dig_words_o[i] = hreg_h[i%H_WORDS];
        end
      end
    end
  end

  // Save read: SHA-2 H0..H7, Keccak lanes 0..24, or a block-buffer word (index 0..20) or a
  // SHA-224/256 schedule-word pair of one half (index BB_PAIR_BASE + k: word 2k in bits 31:0,
  // word 2k+1 in bits 63:32, as the padding unit's pair write put them); registered.
  always_comb begin
    st_rd_data_d = '0;
    if (st_rd_bb_i) begin
      if (st_rd_idx_i[4:3] == BB_PAIR_BASE[4:3]) begin
        st_rd_data_d[HALF_W-1:0] = bbuf_words[{
          st_rd_idx_i[2:0], 1'b0
        }][st_rd_half_i*HALF_W+:HALF_W];
        st_rd_data_d[WORD_W-1:HALF_W] = bbuf_words[{
          st_rd_idx_i[2:0], 1'b1
        }][st_rd_half_i*HALF_W+:HALF_W];
      end else if (st_rd_idx_i < STATE_IDX_W'(BLK_WORDS)) begin
        st_rd_data_d = bbuf_words[st_rd_idx_i];
      end
    end else if (ctrl_keccak) begin
      if (st_rd_idx_i < STATE_IDX_W'(STATE_WORDS)) begin
        st_rd_data_d = bank_lane[st_rd_idx_i] ^ shr_lane[st_rd_idx_i];
      end
    end else if (st_rd_idx_i < STATE_IDX_W'(H_WORDS)) begin
      st_rd_data_d = hreg_h[st_rd_idx_i[2:0]];
    end
  end

  always_ff @(posedge clk_i) begin
    if (st_rd_en_i) begin
      st_rd_data_q <= st_rd_data_d;
    end
  end

  assign st_rd_data_o = st_rd_data_q;

endmodule
