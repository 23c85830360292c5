// hce_cluster_tb_top: unit-test harness of one core cluster.
// Function : instantiates hce_cluster and brings every struct field of its job, read-command,
//            read-data, output, parity, context-store and key-store ports out as a flat port
//            for the cocotb testbench; FEATURES selects the functions the cluster runs.
// Latency  : none added (wires only).
// Handshake: job, read-command, read-data (per lane) and output channels are valid/ready.
module hce_cluster_tb_top
  import hce_pkg::*;
#(
    parameter int unsigned CORE_ID    = 0,
    parameter int unsigned AXI_DATA_W = 128,
    parameter logic [31:0] FEATURES   = HCE_FEATURES,

    parameter int unsigned SHA2_ROUNDS_PER_CYCLE = 1,  // the core's SHA-2 rounds per cycle
    parameter bit          MASKED_KECCAK         = 0   // the core's masked Keccak option
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // Idle clock gating
    input  logic                   cg_disable_i,
    output logic                   cg_gated_o,
    // Job
    input  logic                   job_valid_i,
    output logic                   job_ready_o,
    input  logic [   JOB_ID_W-1:0] job_job_id_i,
    input  logic [  LANE_ID_W-1:0] job_lane_i,
    input  logic [            7:0] job_op_i,
    input  logic [            3:0] job_alg_i,
    input  logic [            5:0] job_flags_i,
    input  logic [            7:0] job_ctx_slot_i,
    input  logic [            7:0] job_key_slot_i,
    input  logic [     ADDR_W-1:0] job_src_addr_i,
    input  logic [      LEN_W-1:0] job_src_len_i,
    input  logic [     ADDR_W-1:0] job_aux_addr_i,
    input  logic [           15:0] job_aux_len0_i,
    input  logic [           15:0] job_aux_len1_i,
    input  logic                   job_retry_i,
    input  logic                   job_ctx_resident_i,
    input  logic                   job_masked_i,
    input  logic [      LEN_W-1:0] job_out_len_i,
    input  logic [          127:0] job_params_i,
    output logic [      LANES-1:0] lane_busy_o,
    output logic [      LANES-1:0] lane_sha256_o,
    // Read commands
    output logic                   rd_cmd_valid_o,
    input  logic                   rd_cmd_ready_i,
    output logic [   STREAM_W-1:0] rd_cmd_stream_o,
    output logic [   JOB_ID_W-1:0] rd_cmd_job_id_o,
    output logic [     ADDR_W-1:0] rd_cmd_addr_o,
    output logic [      LEN_W-1:0] rd_cmd_len_o,
    output logic                   rd_cmd_spill_o,
    output logic [            7:0] rd_cmd_spill_seq_o,
    // Read data, lane 0 and lane 1
    input  logic [      LANES-1:0] rd_valid_i,
    output logic [      LANES-1:0] rd_ready_o,
    input  logic [            4:0] rd0_nbytes_i,
    input  logic                   rd0_last_i,
    input  logic                   rd0_poison_i,
    input  logic                   rd0_bus_err_i,
    input  logic [ AXI_DATA_W-1:0] rd0_data_i,
    input  logic [            4:0] rd1_nbytes_i,
    input  logic                   rd1_last_i,
    input  logic                   rd1_poison_i,
    input  logic                   rd1_bus_err_i,
    input  logic [ AXI_DATA_W-1:0] rd1_data_i,
    // Output words
    output logic                   out_valid_o,
    input  logic                   out_ready_i,
    output logic                   out_kind_o,
    output logic [   JOB_ID_W-1:0] out_job_id_o,
    output logic [     WORD_W-1:0] out_data_o,
    output logic [            3:0] out_nbytes_o,
    output logic                   out_burst_end_o,
    output logic                   out_spill_o,
    output logic                   out_spill_hdr_o,
    output logic [            7:0] out_status_o,
    output logic [           15:0] out_detail_o,
    // Abort and parity
    input  logic [      LANES-1:0] abort_i,
    output logic                   par_evt_corr_o,
    output logic                   par_evt_uncorr_o,
    output logic [           15:0] par_evt_addr_o,
    input  logic                   par_inj_arm_i,
    input  logic                   par_inj_dbl_i,
    input  logic [            7:0] par_inj_bit_a_i,
    input  logic [            7:0] par_inj_bit_b_i,
    output logic                   par_inj_fired_o,
    output logic                   mid_evt_corr_o,
    output logic                   mid_evt_uncorr_o,
    output logic [           15:0] mid_evt_addr_o,
    input  logic                   mid_inj_arm_i,
    input  logic                   mid_inj_dbl_i,
    input  logic [            7:0] mid_inj_bit_a_i,
    input  logic [            7:0] mid_inj_bit_b_i,
    output logic                   mid_inj_fired_o,
    // Context store
    output logic                   ctx_req_valid_o,
    input  logic                   ctx_req_ready_i,
    output logic [            1:0] ctx_req_op_o,
    output logic [ CTX_SLOT_W-1:0] ctx_req_slot_o,
    output logic [ CTX_WIDX_W-1:0] ctx_req_widx_o,
    output logic                   ctx_req_set_valid_o,
    output logic [     WORD_W-1:0] ctx_req_wdata_o,
    input  logic                   ctx_rsp_valid_i,
    input  logic [     WORD_W-1:0] ctx_rsp_rdata_i,
    input  logic                   ctx_rsp_slot_valid_i,
    input  logic                   ctx_rsp_corr_i,
    input  logic                   ctx_rsp_uncorr_i,
    // Key store
    output logic                   key_req_valid_o,
    input  logic                   key_req_ready_i,
    output logic [            1:0] key_req_op_o,
    output logic [  LANE_ID_W-1:0] key_req_lane_o,
    output logic [   KEY_ID_W-1:0] key_req_slot_o,
    output logic [            7:0] key_req_jop_o,
    output logic [            3:0] key_req_alg_o,
    output logic                   key_req_masked_o,
    input  logic                   key_rsp_valid_i,
    input  logic [  LANE_ID_W-1:0] key_rsp_lane_i,
    input  logic [            7:0] key_rsp_status_i,
    input  logic [KEY_BYTES_W-1:0] key_rsp_len_i,
    input  logic [            7:0] key_rsp_gen_i,
    input  logic                   key_beat_valid_i,
    output logic                   key_beat_ready_o,
    input  logic [  LANE_ID_W-1:0] key_beat_lane_i,
    input  logic [     WORD_W-1:0] key_beat_data_i,
    input  logic [     WORD_W-1:0] key_beat_data1_i,
    input  logic [            3:0] key_beat_nbytes_i,
    input  logic                   key_beat_last_i,
    input  logic                   key_beat_err_i,
    input  logic [      LANES-1:0] key_kill_i,
    // Configuration: the FEAT_* bits the cluster was built with
    input  logic [            7:0] tree_limit_i,
    input  logic                   stack_inj_arm_i,
    input  logic                   stack_inj_dbl_i,
    input  logic [            7:0] stack_inj_bit_a_i,
    input  logic [            7:0] stack_inj_bit_b_i,
    output logic                   stack_inj_fired_o,
    output logic [           31:0] features_o,
    // Masked Keccak: PRNG seed words and the entropy time-out
    input  logic                   seed_valid_i,
    output logic                   seed_ready_o,
    input  logic [     WORD_W-1:0] seed_i,
    output logic                   seed_req_o,
    output logic                   seed_rep_o,
    input  logic [           15:0] reseed_perms_i,
    input  logic [           31:0] ent_timeout_i,
    output logic                   rnd_wait_o,
    output logic                   ent_tmo_o,
    output logic                   masked_o
);

  hce_core_job_t                             job;
  hce_rd_cmd_t                               rd_cmd;
  hce_rd_meta_t  [LANES-1:0]                 rd_meta;
  logic          [LANES-1:0][AXI_DATA_W-1:0] rd_data;
  hce_out_word_t                             out_word;
  hce_ecc_evt_t                              par_evt;
  hce_ecc_inj_t                              par_inj;
  hce_ecc_evt_t                              mid_evt;
  hce_ecc_inj_t                              mid_inj;
  hce_ctx_req_t                              ctx_req;
  hce_ctx_rsp_t                              ctx_rsp;
  hce_key_req_t                              key_req;
  hce_key_rsp_t                              key_rsp;
  hce_key_beat_t                             key_beat;
  // Node-stack ports: idle in this bench.
  hce_ecc_inj_t                              stack_inj;
  hce_ecc_evt_t                              stack_evt;
  logic                                      stack_scrub_valid;
  logic          [     15:0]                 stack_scrub_addr;

  assign features_o          = FEATURES;
  assign stack_inj.arm       = stack_inj_arm_i;
  assign stack_inj.dbl       = stack_inj_dbl_i;
  assign stack_inj.bit_a     = stack_inj_bit_a_i;
  assign stack_inj.bit_b     = stack_inj_bit_b_i;
  assign key_req_op_o        = key_req.op;
  assign key_req_lane_o      = key_req.lane;
  assign key_req_slot_o      = key_req.slot;
  assign key_req_jop_o       = key_req.jop;
  assign key_req_alg_o       = key_req.alg;
  assign key_req_masked_o    = key_req.masked;
  assign key_rsp.lane        = key_rsp_lane_i;
  assign key_rsp.status      = hce_status_e'(key_rsp_status_i);
  assign key_rsp.len         = key_rsp_len_i;
  assign key_rsp.gen         = key_rsp_gen_i;
  assign key_beat.lane       = key_beat_lane_i;
  assign key_beat.data       = key_beat_data_i;
  assign key_beat.nbytes     = key_beat_nbytes_i;
  assign key_beat.last       = key_beat_last_i;
  assign key_beat.err        = key_beat_err_i;

  assign ctx_req_op_o        = ctx_req.op;
  assign ctx_req_slot_o      = ctx_req.slot;
  assign ctx_req_widx_o      = ctx_req.widx;
  assign ctx_req_set_valid_o = ctx_req.set_valid;
  assign ctx_req_wdata_o     = ctx_req.wdata;
  assign ctx_rsp.rdata       = ctx_rsp_rdata_i;
  assign ctx_rsp.slot_valid  = ctx_rsp_slot_valid_i;
  assign ctx_rsp.corr        = ctx_rsp_corr_i;
  assign ctx_rsp.uncorr      = ctx_rsp_uncorr_i;

  assign masked_o            = MASKED_KECCAK;
  assign job.masked          = job_masked_i;
  assign job.retry           = job_retry_i;
  assign job.ctx_resident    = job_ctx_resident_i;
  assign job.job_id          = job_job_id_i;
  assign job.lane            = job_lane_i;
  assign job.op              = hce_op_e'(job_op_i);
  assign job.alg             = hce_alg_e'(job_alg_i);
  assign job.flags           = hce_flags_t'(job_flags_i);
  assign job.ctx_slot        = job_ctx_slot_i;
  assign job.key_slot        = job_key_slot_i;
  assign job.src_addr        = job_src_addr_i;
  assign job.src_len         = job_src_len_i;
  assign job.aux_addr        = job_aux_addr_i;
  assign job.aux_len0        = job_aux_len0_i;
  assign job.aux_len1        = job_aux_len1_i;
  assign job.out_len         = job_out_len_i;
  assign job.params          = job_params_i;

  assign rd_cmd_stream_o     = rd_cmd.stream;
  assign rd_cmd_job_id_o     = rd_cmd.job_id;
  assign rd_cmd_addr_o       = rd_cmd.addr;
  assign rd_cmd_len_o        = rd_cmd.len;
  assign rd_cmd_spill_o      = rd_cmd.spill;
  assign rd_cmd_spill_seq_o  = rd_cmd.spill_seq;

  assign rd_meta[0].nbytes   = rd0_nbytes_i;
  assign rd_meta[0].last     = rd0_last_i;
  assign rd_meta[0].poison   = rd0_poison_i;
  assign rd_meta[0].bus_err  = rd0_bus_err_i;
  assign rd_meta[1].nbytes   = rd1_nbytes_i;
  assign rd_meta[1].last     = rd1_last_i;
  assign rd_meta[1].poison   = rd1_poison_i;
  assign rd_meta[1].bus_err  = rd1_bus_err_i;
  assign rd_data[0]          = rd0_data_i;
  assign rd_data[1]          = rd1_data_i;

  assign out_kind_o          = out_word.kind;
  assign out_job_id_o        = out_word.job_id;
  assign out_data_o          = out_word.data;
  assign out_nbytes_o        = out_word.nbytes;
  assign out_burst_end_o     = out_word.burst_end;
  assign out_spill_o         = out_word.spill;
  assign out_spill_hdr_o     = out_word.spill_hdr;
  assign out_status_o        = out_word.status;
  assign out_detail_o        = out_word.detail;

  assign par_evt_corr_o      = par_evt.corr;
  assign par_evt_uncorr_o    = par_evt.uncorr;
  assign par_evt_addr_o      = par_evt.addr;
  assign par_inj.arm         = par_inj_arm_i;
  assign par_inj.dbl         = par_inj_dbl_i;
  assign par_inj.bit_a       = par_inj_bit_a_i;
  assign par_inj.bit_b       = par_inj_bit_b_i;
  assign mid_evt_corr_o      = mid_evt.corr;
  assign mid_evt_uncorr_o    = mid_evt.uncorr;
  assign mid_evt_addr_o      = mid_evt.addr;
  assign mid_inj.arm         = mid_inj_arm_i;
  assign mid_inj.dbl         = mid_inj_dbl_i;
  assign mid_inj.bit_a       = mid_inj_bit_a_i;
  assign mid_inj.bit_b       = mid_inj_bit_b_i;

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

  hce_cluster #(
      .CORE_ID   (CORE_ID),
      .AXI_DATA_W(AXI_DATA_W),
      .FEATURES  (FEATURES),

      .SHA2_ROUNDS_PER_CYCLE(SHA2_ROUNDS_PER_CYCLE),
      .MASKED_KECCAK        (MASKED_KECCAK)
  ) u_cluster (
      .clk_i              (clk_i),
      .rst_ni             (dut_rst_n),
      .job_valid_i        (job_valid_i),
      .job_ready_o        (job_ready_o),
      .job_i              (job),
      .lane_busy_o        (lane_busy_o),
      .lane_sha256_o      (lane_sha256_o),
      .rd_cmd_valid_o     (rd_cmd_valid_o),
      .rd_cmd_ready_i     (rd_cmd_ready_i),
      .rd_cmd_o           (rd_cmd),
      .rd_valid_i         (rd_valid_i),
      .rd_ready_o         (rd_ready_o),
      .rd_meta_i          (rd_meta),
      .rd_data_i          (rd_data),
      .out_valid_o        (out_valid_o),
      .out_ready_i        (out_ready_i),
      .out_o              (out_word),
      .out_hold_i         ('0),
      .abort_i            (abort_i),
      .par_evt_o          (par_evt),
      .par_inj_i          (par_inj),
      .par_inj_fired_o    (par_inj_fired_o),
      .mid_evt_o          (mid_evt),
      .mid_inj_i          (mid_inj),
      .sinj_i             ('0),
      .mid_inj_fired_o    (mid_inj_fired_o),
      .ctx_req_valid_o    (ctx_req_valid_o),
      .ctx_req_ready_i    (ctx_req_ready_i),
      .ctx_req_o          (ctx_req),
      .ctx_rsp_valid_i    (ctx_rsp_valid_i),
      .ctx_rsp_i          (ctx_rsp),
      .key_req_valid_o    (key_req_valid_o),
      .key_req_ready_i    (key_req_ready_i),
      .key_req_o          (key_req),
      .key_rsp_valid_i    (key_rsp_valid_i),
      .key_rsp_i          (key_rsp),
      .key_beat_valid_i   (key_beat_valid_i),
      .key_beat_ready_o   (key_beat_ready_o),
      .key_beat_i         (key_beat),
      .key_beat_data1_i   (key_beat_data1_i),
      .key_kill_i         (key_kill_i),
      .tree_limit_i       (tree_limit_i),
      .stack_inj_i        (stack_inj),
      .stack_inj_fired_o  (stack_inj_fired_o),
      .stack_evt_o        (stack_evt),
      .stack_scrub_i      ('0),
      .stack_scrub_valid_o(stack_scrub_valid),
      .stack_scrub_addr_o (stack_scrub_addr),
      .cg_disable_i       (cg_disable_i),
      .cg_gated_o         (cg_gated_o),
      .seed_valid_i       (seed_valid_i),
      .seed_ready_o       (seed_ready_o),
      .seed_i             (seed_i),
      .seed_req_o         (seed_req_o),
      .seed_rep_o         (seed_rep_o),
      .reseed_perms_i     (reseed_perms_i),
      .ent_timeout_i      (ent_timeout_i),
      .rnd_wait_o         (rnd_wait_o),
      .ent_tmo_o          (ent_tmo_o)
  );

endmodule
