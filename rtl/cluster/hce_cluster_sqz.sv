// hce_cluster_sqz: squeeze path of one core cluster: squeeze unit and rejection sampler.
// Function : the squeeze unit (hce_squeeze) turns the core's digest words into DATA words
//            (truncation, XOF chunks, output byte order). For a SAMPLE job (lane 0 with both
//            lanes idle), from the job's acceptance to its STATUS word every squeeze word goes
//            to the rejection sampler (hce_sampler), and the sampler's coefficient words take
//            the squeeze words' place towards the output mux. The sampler takes every word
//            without waiting on the output path while it has room. Lane 0's squeeze idle also
//            waits for the sampler's last coefficient word; smp_ctrl_full_o stops lane 0's
//            output chunks once the sampler holds its N coefficients.
// Latency  : as hce_squeeze and hce_sampler; the output select is combinational.
// Handshake: valid/ready on the squeeze commands, the digest words and the output words; the
//            sampler starts in the SAMPLE job's accept cycle and ends with its STATUS load.
module hce_cluster_sqz
  import hce_pkg::*;
  import hce_cluster_pkg::*;
#(
    parameter bit MASKED_KECCAK = 0  // the core's masked Keccak option (share 1 of the copy)
) (
    input  logic                                           clk_i,                 // eclk
    input  logic                                           rst_ni,                // low
    // Squeeze commands from the issue unit
    input  logic                                           ctrl_sqz_cmd_valid_i,  // offered
    output logic                                           sqz_ctrl_cmd_ready_o,  // taken
    input  hce_sqz_cmd_t                                   ctrl_sqz_cmd_i,        // command
    output logic                                           sqz_ctrl_done_o,       // last word
    // Digest words from the core
    input  logic                                           core_sqz_dig_valid_i,  // valid
    output logic                                           sqz_core_dig_ready_o,  // free
    input  logic               [BLK_WORDS-1:0][WORD_W-1:0] core_sqz_dig_words_i,  // words
    input  logic               [BLK_WORDS-1:0][WORD_W-1:0] core_sqz_dig_shr1_i,   // share 1
    // SAMPLE job: accept, STATUS load, kill (lane 0)
    input  logic                                           job_valid_i,           // offered
    input  logic                                           job_ready_i,           // taken
    input  hce_op_e                                        job_op_i,              // ... op
    input  logic               [ JOB_ID_W-1:0]             job_id_i,              // ... id
    input  hce_sample_params_t                             job_params_i,          // ... prm
    input  logic                                           smp_status_valid_i,    // STATUS
    input  logic                                           smp_status_ready_i,    // ... taken
    input  logic                                           smp_kill_i,            // killed
    // Squeeze or sampler words to the output mux
    output logic                                           sqz_out_valid_o,       // offered
    input  logic                                           sqz_out_ready_i,       // taken
    output hce_out_word_t                                  sqz_out_word_o,        // word
    output logic                                           sqz_out_fb_o,          // feedback
    output logic               [LANE_ID_W-1:0]             sqz_out_lane_o,        // its lane
    // Lane control
    input  logic               [    LANES-1:0]             lane_sqz_idle_i,       // sqz done
    output logic               [    LANES-1:0]             smp_ctrl_full_o,       // N kept
    output logic               [    LANES-1:0]             ctrl_sqz_idle_o        // all out
);

  // Squeeze unit -> rejection sampler (SAMPLE jobs) -> output mux
  logic                          sqz_raw_valid;
  logic                          sqz_raw_ready;
  hce_out_word_t                 sqz_raw_word;
  logic                          sqz_raw_fb;
  logic          [LANE_ID_W-1:0] sqz_raw_lane;
  logic                          smp_start;
  logic                          smp_end;
  logic                          smp_active;
  logic                          smp_full;
  logic                          smp_idle;
  logic                          smp_in_ready;
  logic                          smp_out_valid;
  hce_out_word_t                 smp_out_word;

  hce_squeeze #(
      .MASKED_KECCAK(MASKED_KECCAK)
  ) u_squeeze (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cmd_valid_i(ctrl_sqz_cmd_valid_i),
      .cmd_ready_o(sqz_ctrl_cmd_ready_o),
      .cmd_i      (ctrl_sqz_cmd_i),
      .dig_valid_i(core_sqz_dig_valid_i),
      .dig_ready_o(sqz_core_dig_ready_o),
      .dig_words_i(core_sqz_dig_words_i),
      .dig_shr1_i (core_sqz_dig_shr1_i),
      .out_valid_o(sqz_raw_valid),
      .out_ready_i(sqz_raw_ready),
      .out_o      (sqz_raw_word),
      .out_fb_o   (sqz_raw_fb),
      .out_lane_o (sqz_raw_lane),
      .done_o     (sqz_ctrl_done_o)
  );

  assign smp_start = job_valid_i && job_ready_i && (job_op_i == OP_SAMPLE);
  assign smp_end   = smp_status_valid_i && smp_status_ready_i;

  hce_sampler u_sampler (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (smp_start),
      .job_id_i   (job_id_i),
      .params_i   (job_params_i),
      .end_i      (smp_end),
      .kill_i     (smp_kill_i),
      .active_o   (smp_active),
      .full_o     (smp_full),
      .idle_o     (smp_idle),
      .in_valid_i (sqz_raw_valid && smp_active),
      .in_ready_o (smp_in_ready),
      .in_data_i  (sqz_raw_word.data),
      .out_valid_o(smp_out_valid),
      .out_ready_i(sqz_out_ready_i),
      .out_o      (smp_out_word)
  );

  assign sqz_out_valid_o = smp_active ? smp_out_valid : sqz_raw_valid;
  assign sqz_out_word_o  = smp_active ? smp_out_word : sqz_raw_word;
  assign sqz_out_fb_o    = !smp_active && sqz_raw_fb;
  assign sqz_out_lane_o  = smp_active ? '0 : sqz_raw_lane;
  assign sqz_raw_ready   = smp_active ? smp_in_ready : sqz_out_ready_i;
  // The lane's status also waits for the sampler's last coefficient word.
  for (genvar l = 0; l < LANES; l++) begin : gen_smp_lane
    assign smp_ctrl_full_o[l] = (l == 0) && smp_full;
    assign ctrl_sqz_idle_o[l] = lane_sqz_idle_i[l] && ((l != 0) || smp_idle);
  end

endmodule
