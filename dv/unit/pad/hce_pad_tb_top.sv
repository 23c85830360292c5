// hce_pad_tb_top: unit-test harness of the padding unit.
// Function : instantiates hce_pad and brings every struct field of its job, word-stream, key,
//            restore, session and block-buffer ports out as a flat port for the cocotb
//            testbench; the byte-stream words of the two lanes are flat per lane.
// Latency  : none added (wires only).
// Handshake: word streams and the key port are valid/ready as in the unit.
module hce_pad_tb_top
  import hce_pkg::*;
  import hce_cluster_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // Controller
    input  logic [      LANES-1:0] start_i,
    input  logic [            3:0] job_alg_i,
    input  logic                   job_xof_plain_i,
    input  logic                   job_src_empty_i,
    input  logic                   job_resume_i,
    input  logic                   job_part_i,
    input  logic                   pfx_enable_i,
    input  logic                   pfx_enc_rate_i,
    input  logic                   pfx_enc0_i,
    input  logic                   pfx_enc1_i,
    input  logic [           15:0] pfx_len0_i,
    input  logic [           15:0] pfx_len1_i,
    input  logic                   pfx_src_i,
    input  logic [            7:0] pfx_xor_byte_i,
    input  logic [            7:0] pfx_fill_byte_i,
    input  logic [            1:0] job_mac_i,
    input  logic [KEY_BYTES_W-1:0] job_key_len_i,
    input  logic [           15:0] job_s_len_i,
    input  logic                   job_kmac_tail_i,
    input  logic [      LEN_W+2:0] job_kmac_l_i,
    input  logic                   job_rebase_i,
    input  logic [      LANES-1:0] flush_i,
    input  logic [      LANES-1:0] taken_i,
    input  logic [      LANES-1:0] hold_i,
    output logic [      LANES-1:0] blk_ready_o,
    output logic [      LANES-1:0] blk_final_o,
    output logic [      LANES-1:0] idle_o,
    // Sequencer word streams
    input  logic [      LANES-1:0] seq_valid_i,
    output logic [      LANES-1:0] seq_ready_o,
    input  logic [     WORD_W-1:0] seq0_data_i,
    input  logic [            3:0] seq0_nbytes_i,
    input  logic                   seq0_last_i,
    input  logic [     WORD_W-1:0] seq1_data_i,
    input  logic [            3:0] seq1_nbytes_i,
    input  logic                   seq1_last_i,
    // Restore writes
    input  logic                   rs_valid_i,
    input  logic [  LANE_ID_W-1:0] rs_lane_i,
    input  logic [            1:0] rs_kind_i,
    input  logic [            4:0] rs_widx_i,
    input  logic [            2:0] rs_nbytes_i,
    input  logic                   rs_plain_i,
    input  logic [     WORD_W-1:0] rs_data_i,
    // Session state
    output logic [          127:0] sess0_cnt_o,
    output logic [            4:0] sess0_widx_o,
    output logic [            2:0] sess0_hold_n_o,
    output logic [           55:0] sess0_hold_o,
    output logic [          127:0] sess1_cnt_o,
    output logic [            4:0] sess1_widx_o,
    output logic [            2:0] sess1_hold_n_o,
    output logic [           55:0] sess1_hold_o,
    // Key port
    input  logic                   key_valid_i,
    output logic                   key_ready_o,
    input  logic [  LANE_ID_W-1:0] key_lane_i,
    input  logic [     WORD_W-1:0] key_data_i,
    input  logic [            3:0] key_nbytes_i,
    input  logic                   key_last_i,
    // Block-buffer writes
    output logic                   bb_wr_valid_o,
    output logic [            4:0] bb_wr_idx_o,
    output logic [      LANES-1:0] bb_wr_half_mask_o,
    output logic [     WORD_W-1:0] bb_wr_data_o
);

  hce_pad_job_t               job;
  hce_byte_word_t [LANES-1:0] seq_word;
  hce_pad_rs_t                rs;
  hce_pad_sess_t  [LANES-1:0] sess;
  hce_key_word_t              key_word;
  hce_bb_wr_t                 bb_wr;

  assign job.alg              = hce_alg_e'(job_alg_i);
  assign job.xof_plain        = job_xof_plain_i;
  assign job.src_empty        = job_src_empty_i;
  assign job.resume           = job_resume_i;
  assign job.part             = job_part_i;
  assign job.pfx.enable       = pfx_enable_i;
  assign job.pfx.enc_rate     = pfx_enc_rate_i;
  assign job.pfx.enc0         = pfx_enc0_i;
  assign job.pfx.enc1         = pfx_enc1_i;
  assign job.pfx.len0         = pfx_len0_i;
  assign job.pfx.len1         = pfx_len1_i;
  assign job.pfx.src          = hce_pfx_src_e'(pfx_src_i);
  assign job.pfx.xor_byte     = pfx_xor_byte_i;
  assign job.pfx.fill_byte    = pfx_fill_byte_i;
  assign job.mac              = hce_pad_mac_e'(job_mac_i);
  assign job.key_len          = job_key_len_i;
  assign job.s_len            = job_s_len_i;
  assign job.kmac_tail        = job_kmac_tail_i;
  assign job.kmac_l           = job_kmac_l_i;
  assign job.rebase           = job_rebase_i;

  assign seq_word[0].data     = seq0_data_i;
  assign seq_word[0].nbytes   = seq0_nbytes_i;
  assign seq_word[0].last     = seq0_last_i;
  assign seq_word[1].data     = seq1_data_i;
  assign seq_word[1].nbytes   = seq1_nbytes_i;
  assign seq_word[1].last     = seq1_last_i;

  assign rs.lane              = rs_lane_i;
  assign rs.kind              = hce_pad_rs_kind_e'(rs_kind_i);
  assign rs.widx              = rs_widx_i;
  assign rs.nbytes            = rs_nbytes_i;
  assign rs.plain             = rs_plain_i;
  assign rs.data              = rs_data_i;

  assign key_word.lane        = key_lane_i;
  assign key_word.word.data   = key_data_i;
  assign key_word.word.nbytes = key_nbytes_i;
  assign key_word.word.last   = key_last_i;

  hce_pad u_pad (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .ctrl_pad_start_i      (start_i),
      .ctrl_pad_job_i        (job),
      .ctrl_pad_flush_i      (flush_i),
      .ctrl_pad_taken_i      (taken_i),
      .ctrl_pad_hold_i       (hold_i),
      .pad_ctrl_blk_ready_o  (blk_ready_o),
      .pad_ctrl_blk_final_o  (blk_final_o),
      .seq_pad_valid_i       (seq_valid_i),
      .seq_pad_ready_o       (seq_ready_o),
      .seq_pad_word_i        (seq_word),
      .ctx_pad_rs_valid_i    (rs_valid_i),
      .ctx_pad_rs_i          (rs),
      .pad_ctrl_idle_o       (idle_o),
      .pad_ctx_sess_o        (sess),
      .key_pad_valid_i       (key_valid_i),
      .key_pad_ready_o       (key_ready_o),
      .key_pad_word_i        (key_word),
      .pad_core_bb_wr_valid_o(bb_wr_valid_o),
      .pad_core_bb_wr_o      (bb_wr)
  );

  assign sess0_cnt_o       = sess[0].cnt;
  assign sess0_widx_o      = sess[0].widx;
  assign sess0_hold_n_o    = sess[0].hold_n;
  assign sess0_hold_o      = sess[0].hold;
  assign sess1_cnt_o       = sess[1].cnt;
  assign sess1_widx_o      = sess[1].widx;
  assign sess1_hold_n_o    = sess[1].hold_n;
  assign sess1_hold_o      = sess[1].hold;
  assign bb_wr_idx_o       = bb_wr.idx;
  assign bb_wr_half_mask_o = bb_wr.half_mask;
  assign bb_wr_data_o      = bb_wr.data;

endmodule
