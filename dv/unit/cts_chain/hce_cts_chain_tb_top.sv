// hce_cts_chain_tb_top: unit-test harness of the chain sequencer of one lane.
// Function : instantiates hce_cts_chain with the template buffer size of the lane under test
//            and brings every struct field out as a flat port for the cocotb testbench.
// Latency  : none added (wires only).
// Handshake: the channels are valid/ready as in the unit.
module hce_cts_chain_tb_top
  import hce_pkg::*;
  import hce_cluster_pkg::*;
#(
    parameter int unsigned TMPL_WORDS = BLK_WORDS
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    // Job
    input  logic                start_i,
    input  logic [         7:0] job_op_i,
    input  logic [         3:0] job_alg_i,
    input  logic [JOB_ID_W-1:0] job_id_i,
    input  logic [        15:0] job_tmpl_len_i,
    input  logic [       127:0] job_params_i,
    input  logic [   LEN_W-1:0] job_out_len_i,
    input  logic [         7:0] job_digest_bytes_i,
    input  logic [         7:0] job_block_bytes_i,
    input  logic                kill_i,
    // Template words
    input  logic                seq_valid_i,
    output logic                seq_ready_o,
    input  logic [  WORD_W-1:0] seq_data_i,
    input  logic [         3:0] seq_nbytes_i,
    input  logic                seq_last_i,
    // Pass descriptors
    output logic                pass_valid_o,
    input  logic                pass_ready_i,
    output logic [         1:0] pass_init_o,
    output logic                pass_last_o,
    output logic [         7:0] pass_fb_bytes_o,
    output logic [        15:0] pass_msg_len_o,
    output logic                pass_bb_patch_o,
    output logic                pass_bb_fb_o,
    // Message words
    output logic                pad_valid_o,
    input  logic                pad_ready_i,
    output logic [  WORD_W-1:0] pad_data_o,
    output logic [         3:0] pad_nbytes_o,
    output logic                pad_last_o,
    // Feedback words
    input  logic                fb_valid_i,
    output logic                fb_ready_o,
    input  logic [  WORD_W-1:0] fb_data_i,
    input  logic [         3:0] fb_nbytes_i,
    input  logic [JOB_ID_W-1:0] fb_job_id_i,
    // Block-buffer patch
    output logic                patch_en_o,
    output logic [BB_BYTES-1:0] patch_fb_be_o,
    output logic [         7:0] patch_fb_off_o,
    output logic [         1:0] patch_ctr_en_o,
    output logic [        11:0] patch_ctr_word_o,
    output logic [        15:0] patch_ctr_be_o,
    output logic [       127:0] patch_ctr_win_o,
    // Status
    output logic                idle_o
);

  hce_cts_job_t   job;
  hce_byte_word_t seq_word;
  hce_cts_pass_t  pass;
  hce_byte_word_t pad_word;
  hce_out_word_t  fb_word;
  hce_bb_patch_t  patch;

  always_comb begin
    job              = '0;
    job.job_id       = job_id_i;
    job.op           = hce_op_e'(job_op_i);
    job.alg          = hce_alg_e'(job_alg_i);
    job.tmpl_len     = job_tmpl_len_i;
    job.params       = job_params_i;
    job.out_len      = job_out_len_i;
    job.digest_bytes = job_digest_bytes_i;
    job.block_bytes  = job_block_bytes_i;
  end

  always_comb begin
    seq_word        = '0;
    seq_word.data   = seq_data_i;
    seq_word.nbytes = seq_nbytes_i;
    seq_word.last   = seq_last_i;
  end

  always_comb begin
    fb_word           = '0;
    fb_word.kind      = OUT_DATA;
    fb_word.job_id    = fb_job_id_i;
    fb_word.data      = fb_data_i;
    fb_word.nbytes    = fb_nbytes_i;
    fb_word.burst_end = 1'b0;
    fb_word.status    = ST_OK;
  end

  assign pass_init_o      = pass.init;
  assign pass_last_o      = pass.last;
  assign pass_fb_bytes_o  = pass.fb_bytes;
  assign pass_msg_len_o   = pass.msg_len;
  assign pass_bb_patch_o  = pass.bb_patch;
  assign pass_bb_fb_o     = pass.bb_fb;
  assign patch_en_o       = patch.en;
  assign patch_fb_be_o    = patch.fb_be;
  assign patch_fb_off_o   = patch.fb_off;
  assign patch_ctr_en_o   = patch.ctr_en;
  assign patch_ctr_word_o = patch.ctr_word;
  assign patch_ctr_be_o   = patch.ctr_be;
  assign patch_ctr_win_o  = patch.ctr_win;
  assign pad_data_o       = pad_word.data;
  assign pad_nbytes_o     = pad_word.nbytes;
  assign pad_last_o       = pad_word.last;

  // Time-zero guard: with random initial values the simulator may see a clock edge with rst_ni
  // high before the testbench drives it; the unit stays in reset until rst_ni was seen low.
  logic tb_rst_seen;
  logic dut_rst_n;
  initial tb_rst_seen = 1'b0;
  // A set-only flag, not a latch in the design: testbench only.
  // verilator lint_off LATCH
  always @(rst_ni) if (!rst_ni) tb_rst_seen = 1'b1;
  // verilator lint_on LATCH
  assign dut_rst_n = rst_ni & tb_rst_seen;

  hce_cts_chain #(
      .TMPL_WORDS(TMPL_WORDS)
  ) u_cts_chain (
      .clk_i                (clk_i),
      .rst_ni               (dut_rst_n),
      .ctrl_cts_start_i     (start_i),
      .ctrl_cts_job_i       (job),
      .ctrl_cts_kill_i      (kill_i),
      .seq_cts_valid_i      (seq_valid_i),
      .seq_cts_ready_o      (seq_ready_o),
      .seq_cts_word_i       (seq_word),
      .cts_ctrl_pass_valid_o(pass_valid_o),
      .ctrl_cts_pass_ready_i(pass_ready_i),
      .cts_ctrl_pass_o      (pass),
      .cts_pad_valid_o      (pad_valid_o),
      .cts_pad_ready_i      (pad_ready_i),
      .cts_pad_word_o       (pad_word),
      .fb_valid_i           (fb_valid_i),
      .fb_ready_o           (fb_ready_o),
      .fb_word_i            (fb_word),
      .bb_patch_o           (patch),
      .cts_ctrl_idle_o      (idle_o)
  );

endmodule
