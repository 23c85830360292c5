// hce_core_tb_top: unit-test harness of the unified core and the squeeze unit.
// Function : instantiates hce_core and hce_squeeze, connects the core's digest copy port to the
//            squeeze and brings every struct field out as a flat port for the cocotb testbench.
// Latency  : none added (wires only).
// Handshake: command, digest and output channels are valid/ready as in the units.
module hce_core_tb_top
  import hce_pkg::*;
#(
    parameter int unsigned SHA2_ROUNDS_PER_CYCLE = 1,  // the core's SHA-2 rounds per cycle
    parameter bit          SILENT_INJ            = 0,  // the core's silent-fault injection
    parameter bit          MASKED_KECCAK         = 0   // the core's masked Keccak option
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // Core command
    input  logic                         core_cmd_valid_i,
    output logic                         core_cmd_ready_o,
    input  logic [                  2:0] core_cmd_op_i,
    input  logic [            LANES-1:0] core_cmd_lane_mask_i,
    input  logic [                  3:0] core_cmd_alg_i,
    input  logic                         core_cmd_mid_i,
    // Block-buffer writes
    input  logic                         bb_wr_valid_i,
    input  logic [                  4:0] bb_wr_idx_i,
    input  logic [            LANES-1:0] bb_wr_half_mask_i,
    input  logic [           WORD_W-1:0] bb_wr_data_i,
    output logic                         bb_taken_o,
    // State save / restore
    input  logic                         st_rd_en_i,
    input  logic [      STATE_IDX_W-1:0] st_rd_idx_i,
    input  logic                         st_rd_bb_i,
    input  logic [        LANE_ID_W-1:0] st_rd_half_i,
    output logic [           WORD_W-1:0] st_rd_data_o,
    input  logic [                  1:0] st_chk_i,
    input  logic                         st_wr_en_i,
    input  logic [      STATE_IDX_W-1:0] st_wr_idx_i,
    input  logic [            LANES-1:0] st_wr_half_mask_i,
    input  logic [           WORD_W-1:0] st_wr_data_i,
    input  logic                         st_wr_mid_i,
    // Status, abort and parity
    output logic                         busy_o,
    input  logic [            LANES-1:0] abort_i,
    output logic [            LANES-1:0] par_err_o,
    output logic [          2*LANES-1:0] par_grp_o,
    input  logic                         par_inj_arm_i,
    input  logic                         par_inj_dbl_i,
    input  logic [                  7:0] par_inj_bit_a_i,
    input  logic [                  7:0] par_inj_bit_b_i,
    output logic                         par_inj_fired_o,
    // Midstate parity report and injection
    output logic [            LANES-1:0] mid_bad_o,
    output logic [            LANES-1:0] mid_multi_o,
    output logic [          2*LANES-1:0] mid_grp_o,
    output logic [LANES*STATE_IDX_W-1:0] mid_word_o,
    input  logic                         mid_inj_arm_i,
    input  logic                         mid_inj_dbl_i,
    input  logic [                  7:0] mid_inj_bit_a_i,
    input  logic [                  7:0] mid_inj_bit_b_i,
    output logic                         mid_inj_fired_o,
    // Silent state-bank fault injection (SILENT_INJ)
    input  logic                         sinj_arm_i,
    input  logic                         sinj_dbl_i,
    input  logic [                  7:0] sinj_bit_a_i,
    input  logic [                  7:0] sinj_bit_b_i,
    // Squeeze command
    input  logic                         sqz_cmd_valid_i,
    output logic                         sqz_cmd_ready_o,
    input  logic [         JOB_ID_W-1:0] sqz_cmd_job_id_i,
    input  logic [        LANE_ID_W-1:0] sqz_cmd_lane_i,
    input  logic [                  3:0] sqz_cmd_alg_i,
    input  logic [                  7:0] sqz_cmd_skip_i,
    input  logic [                  7:0] sqz_cmd_nbytes_i,
    input  logic                         sqz_cmd_last_i,
    input  logic                         sqz_cmd_fb_i,
    // Output words
    output logic                         out_valid_o,
    input  logic                         out_ready_i,
    output logic                         out_kind_o,
    output logic [         JOB_ID_W-1:0] out_job_id_o,
    output logic [           WORD_W-1:0] out_data_o,
    output logic [                  3:0] out_nbytes_o,
    output logic                         out_burst_end_o,
    output logic [                  7:0] out_status_o,
    output logic [                 15:0] out_detail_o,
    output logic                         done_o,
    output logic                         out_fb_o,
    output logic [        LANE_ID_W-1:0] out_lane_o,
    // Digest copy (monitor only)
    output logic                         dig_valid_o,
    output logic                         dig_ready_o,
    output logic [ BLK_WORDS*WORD_W-1:0] dig_words_o,
    // Masked Keccak (MASKED_KECCAK = 1)
    input  logic                         core_cmd_masked_i,
    input  logic [           WORD_W-1:0] bb_wr_data1_i,
    input  logic                         seed_valid_i,
    output logic                         seed_ready_o,
    input  logic [           WORD_W-1:0] seed_i,
    output logic                         seed_req_o,
    output logic                         seed_rep_o,
    input  logic [                 15:0] reseed_perms_i,
    output logic                         rnd_wait_o,
    input  logic                         shr_inj_arm_i,
    input  logic                         shr_inj_dbl_i,
    input  logic [                  7:0] shr_inj_bit_a_i,
    input  logic [                  7:0] shr_inj_bit_b_i,
    output logic                         shr_inj_fired_o
);

  hce_core_cmd_t                                  core_cmd;
  hce_bb_wr_t                                     bb_wr;
  hce_ecc_inj_t                                   par_inj;
  hce_ecc_inj_t                                   mid_inj;
  hce_ecc_inj_t                                   sinj;
  hce_ecc_inj_t                                   shr_inj;
  logic          [    LANES-1:0][            1:0] mid_grp;
  logic          [    LANES-1:0][STATE_IDX_W-1:0] mid_word;
  hce_sqz_cmd_t                                   sqz_cmd;
  hce_out_word_t                                  out_word;
  logic          [    LANES-1:0][            1:0] par_grp;
  logic          [BLK_WORDS-1:0][     WORD_W-1:0] core_sqz_dig_words;
  logic          [BLK_WORDS-1:0][     WORD_W-1:0] core_sqz_dig_shr1;

  assign core_cmd.op        = hce_core_op_e'(core_cmd_op_i);
  assign core_cmd.lane_mask = core_cmd_lane_mask_i;
  assign core_cmd.alg       = hce_alg_e'(core_cmd_alg_i);
  assign core_cmd.mid       = core_cmd_mid_i;

  assign bb_wr.idx          = bb_wr_idx_i;
  assign bb_wr.half_mask    = bb_wr_half_mask_i;
  assign bb_wr.data         = bb_wr_data_i;

  assign par_inj.arm        = par_inj_arm_i;
  assign par_inj.dbl        = par_inj_dbl_i;
  assign par_inj.bit_a      = par_inj_bit_a_i;
  assign par_inj.bit_b      = par_inj_bit_b_i;
  assign sinj.arm           = sinj_arm_i;
  assign sinj.dbl           = sinj_dbl_i;
  assign sinj.bit_a         = sinj_bit_a_i;
  assign sinj.bit_b         = sinj_bit_b_i;

  assign mid_inj.arm        = mid_inj_arm_i;
  assign mid_inj.dbl        = mid_inj_dbl_i;
  assign mid_inj.bit_a      = mid_inj_bit_a_i;
  assign mid_inj.bit_b      = mid_inj_bit_b_i;
  assign shr_inj.arm        = shr_inj_arm_i;
  assign shr_inj.dbl        = shr_inj_dbl_i;
  assign shr_inj.bit_a      = shr_inj_bit_a_i;
  assign shr_inj.bit_b      = shr_inj_bit_b_i;
  assign mid_grp_o          = mid_grp;
  assign mid_word_o         = mid_word;

  assign sqz_cmd.job_id     = sqz_cmd_job_id_i;
  assign sqz_cmd.lane       = sqz_cmd_lane_i;
  assign sqz_cmd.alg        = hce_alg_e'(sqz_cmd_alg_i);
  assign sqz_cmd.skip       = sqz_cmd_skip_i;
  assign sqz_cmd.nbytes     = sqz_cmd_nbytes_i;
  assign sqz_cmd.last       = sqz_cmd_last_i;
  assign sqz_cmd.fb         = sqz_cmd_fb_i;

  assign out_kind_o         = out_word.kind;
  assign out_job_id_o       = out_word.job_id;
  assign out_data_o         = out_word.data;
  assign out_nbytes_o       = out_word.nbytes;
  assign out_burst_end_o    = out_word.burst_end;
  assign out_status_o       = out_word.status;
  assign out_detail_o       = out_word.detail;
  assign par_grp_o          = par_grp;
  // The digest-copy monitor sees the joined state (a masked job's copy comes as two shares).
  assign dig_words_o        = core_sqz_dig_words ^ core_sqz_dig_shr1;

  // Time-zero guard: with random initial values the simulator may see a clock edge with rst_ni
  // high before the testbench drives it; the units stay in reset until rst_ni was seen low.
  logic tb_rst_seen;
  logic dut_rst_n;
  initial tb_rst_seen = 1'b0;
  // A set-only flag, not a latch in the design: testbench only.
  // verilator lint_off LATCH
  always @(rst_ni) if (!rst_ni) tb_rst_seen = 1'b1;
  // verilator lint_on LATCH
  assign dut_rst_n = rst_ni & tb_rst_seen;

  hce_core #(
      .SHA2_ROUNDS_PER_CYCLE(SHA2_ROUNDS_PER_CYCLE),
      .SILENT_INJ           (SILENT_INJ),
      .MASKED_KECCAK        (MASKED_KECCAK)
  ) u_core (
      .clk_i            (clk_i),
      .rst_ni           (dut_rst_n),
      .cmd_valid_i      (core_cmd_valid_i),
      .cmd_ready_o      (core_cmd_ready_o),
      .cmd_i            (core_cmd),
      .bb_wr_valid_i    (bb_wr_valid_i),
      .bb_wr_i          (bb_wr),
      .bb_taken_o       (bb_taken_o),
      .bb_patch_i       ('0),
      .dig_valid_o      (dig_valid_o),
      .dig_ready_i      (dig_ready_o),
      .dig_words_o      (core_sqz_dig_words),
      .st_rd_en_i       (st_rd_en_i),
      .st_rd_idx_i      (st_rd_idx_i),
      .st_rd_bb_i       (st_rd_bb_i),
      .st_rd_half_i     (st_rd_half_i),
      .st_rd_data_o     (st_rd_data_o),
      .st_chk_i         (st_chk_i),
      .st_wr_en_i       (st_wr_en_i),
      .st_wr_idx_i      (st_wr_idx_i),
      .st_wr_half_mask_i(st_wr_half_mask_i),
      .st_wr_data_i     (st_wr_data_i),
      .st_wr_mid_i      (st_wr_mid_i),
      .busy_o           (busy_o),
      .abort_i          (abort_i),
      .par_err_o        (par_err_o),
      .par_grp_o        (par_grp),
      .par_inj_i        (par_inj),
      .par_inj_fired_o  (par_inj_fired_o),
      .mid_bad_o        (mid_bad_o),
      .mid_multi_o      (mid_multi_o),
      .mid_grp_o        (mid_grp),
      .mid_word_o       (mid_word),
      .mid_inj_i        (mid_inj),
      .mid_inj_fired_o  (mid_inj_fired_o),
      .sinj_i           (sinj),
      .cmd_masked_i     (core_cmd_masked_i),
      .bb_wr_data1_i    (bb_wr_data1_i),
      .seed_valid_i     (seed_valid_i),
      .seed_ready_o     (seed_ready_o),
      .seed_i           (seed_i),
      .seed_req_o       (seed_req_o),
      .seed_rep_o       (seed_rep_o),
      .reseed_perms_i   (reseed_perms_i),
      .rnd_wait_o       (rnd_wait_o),
      .shr_inj_i        (shr_inj),
      .shr_inj_fired_o  (shr_inj_fired_o),
      .dig_shr1_o       (core_sqz_dig_shr1)
  );

  hce_squeeze #(
      .MASKED_KECCAK(MASKED_KECCAK)
  ) u_squeeze (
      .clk_i      (clk_i),
      .rst_ni     (dut_rst_n),
      .cmd_valid_i(sqz_cmd_valid_i),
      .cmd_ready_o(sqz_cmd_ready_o),
      .cmd_i      (sqz_cmd),
      .dig_valid_i(dig_valid_o),
      .dig_ready_o(dig_ready_o),
      .dig_words_i(core_sqz_dig_words),
      .dig_shr1_i (core_sqz_dig_shr1),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_o      (out_word),
      .out_fb_o   (out_fb_o),
      .out_lane_o (out_lane_o),
      .done_o     (done_o)
  );

endmodule
