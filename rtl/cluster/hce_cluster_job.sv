// hce_cluster_job: job accept, decode and job fields of the two lanes of one cluster.
// Function : decodes the offered job (hce_cluster_dec: lane rule, flow, start descriptors) and
//            accepts it when its lane is idle and the other lane is idle or runs a pairable
//            SHA-224/256 job, and no padding start of a running lane competes with the job's
//            own start; a paired TREE is accepted on both lanes. Starts the sequencer, the
//            chain and tree sequencer and the key-store ACQUIRE in the accept cycle (the
//            padding start goes through hce_cluster_grant). Holds each lane's job fields,
//            current pass, output position and kept-context metadata (hce_cluster_lane).
// Latency  : job_ready_o and the starts are combinational from the offered job and the lane
//            state; the fields load as hce_cluster_lane.
// Handshake: valid/ready on the job; the starts are one-cycle pulses in the accept cycle.
module hce_cluster_job
  import hce_pkg::*;
  import hce_cluster_pkg::*;
#(
    parameter logic [31:0] FEATURES = HCE_FEATURES,  // FEAT_* bits: functions this build runs
    parameter int unsigned TREE_JOBS = 1  // tree contexts per core (1 or 2)
) (
    input logic clk_i,  // eclk
    // Jobs from the dispatcher
    input logic job_valid_i,  // offered
    output logic job_ready_o,  // taken
    input hce_core_job_t job_i,  // job
    input logic [LANES-1:0] lane_busy_i,  // has a job
    input logic [LANES-1:0] lane_sha256_i,  // pairable
    input logic late_busy_i,  // pad start due
    // Accept and the decode the lane control uses
    output logic job_accept_o,  // taken
    output logic [LANES-1:0] own_accept_o,  // its own lane
    output logic [LANES-1:0] lane_accept_o,  // lanes taking it
    output logic job_resident_o,  // resident
    output logic dec_pairs_o,  // SHA-256 pair
    output logic dec_tree_pair_o,  // TREE, 2 lanes
    output logic dec_supported_o,  // runs
    output logic dec_cont_o,  // continues
    output logic dec_mac_o,  // HMAC/KMAC
    output logic dec_pass_o,  // CHAIN/TREE
    output logic dec_pad_start_o,  // pad start
    output hce_pad_job_t dec_pad_job_o,  // ... framing
    // Starts in the accept cycle
    output logic [LANES-1:0] ctrl_seq_start_o,  // sequencer
    output hce_seq_job_t ctrl_seq_job_o,  // segments
    output logic [LANES-1:0] ctrl_cts_start_o,  // cts
    output hce_cts_job_t ctrl_cts_job_o,  // its job
    output logic [LANES-1:0] ctrl_key_acquire_o,  // ACQUIRE
    output logic [KEY_ID_W-1:0] ctrl_key_slot_o,  // ... slot
    output hce_op_e ctrl_key_jop_o,  // ... op
    output hce_alg_e ctrl_key_alg_o,  // ... alg
    // Lane events and grants (from the lane control)
    input logic [LANES-1:0] lane_in_pass_i,  // LS_PASS
    input logic [LANES-1:0] lane_in_save_i,  // LS_SAVE
    input logic [LANES-1:0] lane_init_done_i,  // INIT granted
    input logic [LANES-1:0] lane_outer_i,  // outer due
    input logic [LANES-1:0] lane_to_output_i,  // to output
    input logic [LANES-1:0] lane_to_outer_i,  // to outer
    input logic [LANES-1:0] lane_digest_gnt_i,  // DIGEST
    input logic [LANES-1:0] lane_start_gnt_i,  // pad start
    input logic [LANES-1:0] lane_pass_gnt_i,  // pass taken
    input logic [LANES-1:0] lane_rst_ok_i,  // restored
    input logic [LANES-1:0] lane_save_ok_i,  // saved
    // Chain and tree sequencer pass descriptors
    input hce_cts_pass_t [LANES-1:0] cts_ctrl_pass_i,  // pass
    // Key-store answers
    input logic [LANES-1:0] key_ok_i,  // ACQUIRE ok
    input logic [LANES-1:0][KEY_BYTES_W-1:0] key_ctrl_rsp_len_i,  // ... len
    input logic [LANES-1:0][7:0] key_ctrl_rsp_gen_i,  // ... gen
    // Restored metadata
    input hce_ctx_meta_t ctx_lane_meta_i,  // meta
    // Job fields to the lane control
    output logic [LANES-1:0][JOB_ID_W-1:0] job_id_o,  // job id
    output hce_alg_e [LANES-1:0] job_alg_o,  // alg
    output logic [LANES-1:0][CTX_SLOT_W-1:0] job_slot_o,  // ctx slot
    output logic [LANES-1:0] job_part_o,  // non-final
    output logic [LANES-1:0] job_sqz_o,  // squeeze part
    output logic [LANES-1:0] job_save_sqz_o,  // save sqz
    output logic [LANES-1:0] job_mac_o,  // HMAC/KMAC
    output logic [LANES-1:0] job_kmac_o,  // KMAC
    output logic [LANES-1:0] job_pass_o,  // CHAIN/TREE
    output logic [LANES-1:0] job_tree_o,  // TREE
    output logic [LANES-1:0] job_cts_o,  // uses cts
    output logic [LANES-1:0] job_src_cts_o,  // msg: cts
    output logic [LANES-1:0] job_mid_o,  // INIT mid
    output logic [LANES-1:0] job_fb_pass_o,  // feedback
    // Output position
    output logic [LANES-1:0] pos_used_o,  // skip = rate
    output logic [LANES-1:0] pos_more_o,  // not last
    output logic [LANES-1:0] pos_final_gnt_o,  // last DIGEST
    output hce_sqz_cmd_t [LANES-1:0] lane_sqz_cmd_o,  // squeeze
    // Padding job of a later start
    output hce_pad_job_t [LANES-1:0] late_job_o,  // framing
    // Save/restore fields and kept context
    output hce_ctx_lane_req_t [LANES-1:0] lane_ctx_o,  // fields
    output logic [LANES-1:0] cm_match_o,  // job fits
    output logic [LANES-1:0] cm_key_bad_o,  // other key
    output logic [LANES-1:0] cm_wide_o  // both halves
);

  logic [LANE_ID_W-1:0] dec_lane;
  logic dec_sqz;
  logic dec_part;
  logic dec_first;
  logic dec_kmac;
  logic dec_tree;
  logic dec_cts;
  logic dec_outer;
  logic dec_plain;
  logic dec_save_sqz;
  logic [LEN_W-1:0] dec_out_len;
  logic dec_seq_start;
  logic job_other;

  // -----------------------------------------------------------------------------------------
  // Accept
  // -----------------------------------------------------------------------------------------
  hce_cluster_dec #(
      .FEATURES (FEATURES),
      .TREE_JOBS(TREE_JOBS)
  ) u_dec (
      .job_i          (job_i),
      .dec_lane_o     (dec_lane),
      .dec_pairs_o    (dec_pairs_o),
      .dec_tree_pair_o(dec_tree_pair_o),
      .dec_supported_o(dec_supported_o),
      .dec_sqz_o      (dec_sqz),
      .dec_part_o     (dec_part),
      .dec_cont_o     (dec_cont_o),
      .dec_first_o    (dec_first),
      .dec_mac_o      (dec_mac_o),
      .dec_kmac_o     (dec_kmac),
      .dec_pass_o     (dec_pass_o),
      .dec_tree_o     (dec_tree),
      .dec_cts_o      (dec_cts),
      .dec_outer_o    (dec_outer),
      .dec_plain_o    (dec_plain),
      .dec_save_sqz_o (dec_save_sqz),
      .dec_out_len_o  (dec_out_len),
      .dec_seq_start_o(dec_seq_start),
      .dec_seq_job_o  (ctrl_seq_job_o),
      .dec_pad_start_o(dec_pad_start_o),
      .dec_pad_job_o  (dec_pad_job_o),
      .dec_cts_job_o  (ctrl_cts_job_o)
  );

  assign job_other = !dec_lane;
  assign job_resident_o = dec_cont_o && job_i.ctx_resident;

  // A padding start of a running lane goes before a HASH job's start in the accept cycle: the
  // padding unit takes one start per cycle.
  assign job_ready_o = !lane_busy_i[dec_lane] &&
      (!lane_busy_i[job_other] || (dec_pairs_o && lane_sha256_i[job_other])) &&
      !(dec_pad_start_o && dec_supported_o && late_busy_i);
  assign job_accept_o = job_valid_i && job_ready_o;
  assign own_accept_o = job_accept_o ? (LANES'(1) << dec_lane) : '0;
  // A paired tree is accepted on both lanes (dec_lane is 0 for a TREE; both lanes are idle).
  assign lane_accept_o = own_accept_o |
      ((job_accept_o && dec_supported_o && dec_tree_pair_o) ? LANES'(2) : '0);

  assign ctrl_seq_start_o = dec_seq_start ? own_accept_o : '0;
  // Lane 1's start bit of a TREE job tells the tree sequencer that the job is paired.
  assign ctrl_cts_start_o = (dec_supported_o && dec_cts) ? lane_accept_o : '0;
  assign ctrl_key_acquire_o = (dec_supported_o && dec_mac_o) ? own_accept_o : '0;
  assign ctrl_key_slot_o = job_i.key_slot;
  assign ctrl_key_jop_o = job_i.op;
  assign ctrl_key_alg_o = job_i.alg;

  // -----------------------------------------------------------------------------------------
  // Job fields, current pass, output position and kept-context metadata
  // -----------------------------------------------------------------------------------------
  hce_cluster_lane u_lane (
      .clk_i             (clk_i),
      .lane_accept_i     (lane_accept_o),
      .job_i             (job_i),
      .job_resident_i    (job_resident_o),
      .dec_supported_i   (dec_supported_o),
      .dec_sqz_i         (dec_sqz),
      .dec_part_i        (dec_part),
      .dec_cont_i        (dec_cont_o),
      .dec_first_i       (dec_first),
      .dec_mac_i         (dec_mac_o),
      .dec_kmac_i        (dec_kmac),
      .dec_pass_i        (dec_pass_o),
      .dec_tree_i        (dec_tree),
      .dec_cts_i         (dec_cts),
      .dec_outer_i       (dec_outer),
      .dec_plain_i       (dec_plain),
      .dec_save_sqz_i    (dec_save_sqz),
      .dec_out_len_i     (dec_out_len),
      .lane_in_pass_i    (lane_in_pass_i),
      .lane_in_save_i    (lane_in_save_i),
      .lane_init_done_i  (lane_init_done_i),
      .lane_outer_i      (lane_outer_i),
      .lane_to_output_i  (lane_to_output_i),
      .lane_to_outer_i   (lane_to_outer_i),
      .lane_digest_gnt_i (lane_digest_gnt_i),
      .lane_start_gnt_i  (lane_start_gnt_i),
      .lane_pass_gnt_i   (lane_pass_gnt_i),
      .lane_rst_ok_i     (lane_rst_ok_i),
      .lane_save_ok_i    (lane_save_ok_i),
      .cts_ctrl_pass_i   (cts_ctrl_pass_i),
      .key_ok_i          (key_ok_i),
      .key_ctrl_rsp_len_i(key_ctrl_rsp_len_i),
      .key_ctrl_rsp_gen_i(key_ctrl_rsp_gen_i),
      .ctx_lane_meta_i   (ctx_lane_meta_i),
      .job_id_o          (job_id_o),
      .job_alg_o         (job_alg_o),
      .job_slot_o        (job_slot_o),
      .job_part_o        (job_part_o),
      .job_sqz_o         (job_sqz_o),
      .job_save_sqz_o    (job_save_sqz_o),
      .job_mac_o         (job_mac_o),
      .job_kmac_o        (job_kmac_o),
      .job_pass_o        (job_pass_o),
      .job_tree_o        (job_tree_o),
      .job_cts_o         (job_cts_o),
      .job_src_cts_o     (job_src_cts_o),
      .job_mid_o         (job_mid_o),
      .job_fb_pass_o     (job_fb_pass_o),
      .pos_used_o        (pos_used_o),
      .pos_more_o        (pos_more_o),
      .pos_final_gnt_o   (pos_final_gnt_o),
      .lane_sqz_cmd_o    (lane_sqz_cmd_o),
      .late_job_o        (late_job_o),
      .lane_ctx_o        (lane_ctx_o),
      .cm_match_o        (cm_match_o),
      .cm_key_bad_o      (cm_key_bad_o),
      .cm_wide_o         (cm_wide_o)
  );

endmodule
