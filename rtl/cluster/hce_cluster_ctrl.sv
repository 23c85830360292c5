// hce_cluster_ctrl: lane control of one core cluster (two lanes).
// Function : accepts jobs per lane (hce_cluster_dec gives the lane rule), starts the sequencer,
//            the padding unit and the chain and tree sequencer, and runs each lane's job as a
//            series of passes: a pass is CORE_INIT (IV, restore of a session context or of a
//            CHAIN/TREE midstate, or the core's midstate store), blocks, then its DIGESTs:
//            output chunks (CORE_PERMUTE between XOF chunks) or one feedback DIGEST whose words
//            go back to the chain and tree sequencer. HASH has one pass; HMAC and KMAC wait for
//            the key store's answer first, a final HMAC part runs the outer pass on its inner
//            digest; CHAIN and TREE take their passes from the chain and tree sequencer. Then
//            save (non-final parts, XOF squeeze state), clear, status. Accept, decode and job
//            fields in hce_cluster_job; lane states in hce_cluster_state; padding starts, pass
//            grants, midstate check in hce_cluster_grant; kill events, STATUS in hce_cluster_evt;
//            commands through hce_cluster_issue, saves and restores through hce_cluster_ctx,
//            keys through hce_cluster_key. Every event ends only its lane's job.
// Latency  : a HASH job starts the sequencer and padding unit in its accept cycle; a later
//            padding start (MAC answer, HMAC outer pass, CHAIN/TREE pass) in the cycle its lane
//            is ready, one lane per cycle and before an accept; a kill acts in the cycle its
//            registered event is present.
// Handshake: valid/ready on the job, the per-lane status and the pass descriptors; lane
//            requests to the issue unit and save/restore engine are held until granted or done.
module hce_cluster_ctrl
  import hce_pkg::*;
  import hce_cluster_pkg::*;
#(
    parameter logic [31:0] FEATURES = HCE_FEATURES,  // FEAT_* bits: functions this build runs
    parameter int unsigned TREE_JOBS = 1  // tree contexts per core (1 or 2)
) (
    input  logic                                              clk_i,                    // eclk
    input  logic                                              rst_ni,                   // low
    // Jobs from the dispatcher
    input  logic                                              job_valid_i,              // offered
    output logic                                              job_ready_o,              // taken
    input  hce_core_job_t                                     job_i,                    // job
    output logic              [   LANES-1:0]                  lane_busy_o,              // has job
    output logic              [   LANES-1:0]                  lane_sha256_o,            // pairable
    input  logic              [   LANES-1:0]                  abort_i,                  // ABORTED
    // Sequencer
    output logic              [   LANES-1:0]                  ctrl_seq_start_o,         // starts
    output hce_seq_job_t                                      ctrl_seq_job_o,           // segments
    output logic              [   LANES-1:0]                  ctrl_seq_kill_o,          // drain
    input  logic              [   LANES-1:0]                  seq_ctrl_idle_i,          // quiet
    input  logic              [   LANES-1:0]                  seq_ctrl_poison_i,        // poisoned
    input  logic              [   LANES-1:0]                  seq_ctrl_bus_err_i,       // ... bus
    // Padding unit
    output logic              [   LANES-1:0]                  ctrl_pad_start_o,         // starts
    output hce_pad_job_t                                      ctrl_pad_job_o,           // framing
    output logic              [   LANES-1:0]                  ctrl_pad_flush_o,         // drop job
    output logic              [   LANES-1:0]                  ctrl_pad_src_cts_o,       // msg: cts
    input  logic              [   LANES-1:0]                  pad_ctrl_blk_final_i,     // last blk
    input  logic              [   LANES-1:0]                  pad_ctrl_idle_i,          // written
    // Chain and tree sequencer
    output logic              [   LANES-1:0]                  ctrl_cts_start_o,         // starts
    output hce_cts_job_t                                      ctrl_cts_job_o,           // its job
    output logic              [   LANES-1:0]                  ctrl_cts_kill_o,          // job ends
    output logic              [   LANES-1:0]                  ctrl_cts_tree_o,          // tree's
    input  logic              [   LANES-1:0]                  cts_ctrl_pass_valid_i,    // pass
    output logic              [   LANES-1:0]                  ctrl_cts_pass_ready_o,    // taken
    input  hce_cts_pass_t     [   LANES-1:0]                  cts_ctrl_pass_i,          // ... it
    input  logic              [   LANES-1:0]                  cts_ctrl_done_i,          // 1 leaf
    input  logic              [   LANES-1:0]                  cts_ctrl_err_i,           // error
    input  hce_status_e       [   LANES-1:0]                  cts_ctrl_err_status_i,    // ... st
    input  logic              [   LANES-1:0][           15:0] cts_ctrl_err_detail_i,    // ... det
    input  logic              [   LANES-1:0]                  cts_ctrl_idle_i,          // quiet
    input  logic              [   LANES-1:0]                  cts_ctrl_join_i,          // pass due
    // Key-store port
    output logic              [   LANES-1:0]                  ctrl_key_acquire_o,       // ACQUIRE
    output logic              [KEY_ID_W-1:0]                  ctrl_key_slot_o,          // ... slot
    output hce_op_e                                           ctrl_key_jop_o,           // ... op
    output hce_alg_e                                          ctrl_key_alg_o,           // ... alg
    output logic              [   LANES-1:0]                  ctrl_key_fetch_o,         // FETCH
    output logic              [   LANES-1:0]                  ctrl_key_end_o,           // use over
    input  logic              [   LANES-1:0]                  key_ctrl_rsp_valid_i,     // answer
    input  hce_status_e       [   LANES-1:0]                  key_ctrl_rsp_status_i,    // ... st
    input  logic              [   LANES-1:0][KEY_BYTES_W-1:0] key_ctrl_rsp_len_i,       // ... len
    input  logic              [   LANES-1:0][            7:0] key_ctrl_rsp_gen_i,       // ... gen
    input  logic              [   LANES-1:0]                  key_ctrl_zeroized_i,      // zeroize
    input  logic              [   LANES-1:0]                  key_ctrl_ecc_i,           // key ECC
    input  logic              [   LANES-1:0]                  key_ctrl_idle_i,          // quiet
    // Issue unit
    output logic              [   LANES-1:0]                  lane_req_o,               // command
    output hce_core_cmd_t     [   LANES-1:0]                  lane_cmd_o,               // ... it
    output logic              [   LANES-1:0]                  lane_digest_o,            // DIGEST
    output hce_sqz_cmd_t      [   LANES-1:0]                  lane_sqz_cmd_o,           // squeeze
    input  logic              [   LANES-1:0]                  lane_gnt_i,               // granted
    output logic              [   LANES-1:0]                  lane_absorbing_o,         // blocks
    output logic              [   LANES-1:0]                  lane_joining_o,           // next pass
    output logic              [   LANES-1:0]                  lane_waits_o,             // may wait
    output hce_alg_e          [   LANES-1:0]                  lane_alg_o,               // alg
    output logic              [   LANES-1:0]                  lane_drop_o,              // killed
    input  logic              [   LANES-1:0]                  lane_blk_gnt_i,           // in block
    input  logic              [   LANES-1:0]                  lane_untaken_i,           // not cap.
    input  logic              [   LANES-1:0]                  lane_sqz_idle_i,          // sqz done
    output logic              [   LANES-1:0]                  lane_pad_wait_o,          // hold pad
    output logic              [   LANES-1:0]                  lane_bb_patch_o,          // own blk
    // Save/restore engine
    output logic              [   LANES-1:0]                  lane_save_req_o,          // save
    output logic              [   LANES-1:0]                  lane_rst_req_o,           // restore
    output hce_ctx_lane_req_t [   LANES-1:0]                  lane_ctx_o,               // fields
    output logic              [   LANES-1:0]                  lane_kill_o,              // killed
    input  logic              [   LANES-1:0]                  ctx_lane_done_i,          // finished
    input  hce_ctx_res_e                                      ctx_lane_res_i,           // result
    input  hce_ctx_meta_t                                     ctx_lane_meta_i,          // meta
    input  logic              [   LANES-1:0]                  ctx_lane_lock_i,          // locked
    // Core parity reports and the parity event
    output logic              [   LANES-1:0]                  ctrl_core_abort_o,        // drop upd
    input  logic              [   LANES-1:0]                  core_ctrl_par_err_i,      // parity
    input  logic              [   LANES-1:0][            1:0] core_ctrl_par_grp_i,      // halves
    input  logic              [   LANES-1:0][STATE_IDX_W-1:0] core_ctrl_par_lane_i,     // lane
    input  logic              [   LANES-1:0]                  core_ctrl_par_multi_i,    // multi
    output hce_ecc_evt_t                                      par_evt_o,                // event
    // Core midstate parity report (registered levels) and the midstate event
    input  logic              [   LANES-1:0]                  core_ctrl_mid_bad_i,      // error
    input  logic              [   LANES-1:0]                  core_ctrl_mid_multi_i,    // 2+ grp
    input  logic              [   LANES-1:0][            1:0] core_ctrl_mid_grp_i,      // halves
    input  logic              [   LANES-1:0][STATE_IDX_W-1:0] core_ctrl_mid_word_i,     // word
    output hce_ecc_evt_t                                      mid_evt_o,                // event
    // Status words to the output mux, one register per lane
    output logic              [   LANES-1:0]                  ctrl_out_status_valid_o,  // offered
    input  logic              [   LANES-1:0]                  out_ctrl_status_ready_i,  // taken
    output hce_out_word_t     [   LANES-1:0]                  ctrl_out_status_o,        // words
    // Rejection sampler (SAMPLE jobs): N coefficients kept, no further output chunk
    input  logic              [   LANES-1:0]                  smp_ctrl_full_i,          // stop
    // Kept CHAIN midstate held in the core (no idle clock gating)
    output logic                                              mid_held_o                // held
);

  // Job decode and accept (hce_cluster_job)
  logic dec_pairs;
  logic dec_tree_pair;
  logic dec_supported;
  logic dec_cont;
  logic dec_mac;
  logic dec_pass;
  logic dec_pad_start;
  hce_pad_job_t dec_pad_job;
  logic job_resident;
  logic job_accept;
  logic [LANES-1:0] lane_accept;
  logic [LANES-1:0] own_accept;  // the job's own lane (a paired tree's lane 0)
  // Paired TREE (both lanes run nodes of one tree): lane 0 owns the job (sequencer, status
  // word, kill); lane 1 is its partner, accepted with it, ending with it, sending no status.
  logic [LANES-1:0] tpair_q;  // the lane runs a paired tree (owner or partner)

  // Lane state and its flags (hce_cluster_state)
  hce_lane_state_e [LANES-1:0] ls_q;
  hce_lane_flags_t [LANES-1:0] lf_q;
  logic [LANES-1:0] init_done_q;  // the pass's CORE_INIT is granted (or the lane is resident)
  logic [LANES-1:0] rst_done_q;  // restore complete (or none needed)
  logic [LANES-1:0] need_permute_q;
  logic [LANES-1:0] kill_q;
  logic [LANES-1:0] saved_q;  // the job's context is saved: the job completes
  logic [LANES-1:0] key_wait_q;  // the key store's answer is due
  logic [LANES-1:0] bbp_q;  // the pass's block is the core's patched image (no padding)
  logic [LANES-1:0] res_bad_q;  // resident job on a kept context that does not match

  // Job fields and output position (hce_cluster_lane)
  logic [LANES-1:0][JOB_ID_W-1:0] job_id_q;
  hce_alg_e [LANES-1:0] alg_q;
  logic [LANES-1:0][CTX_SLOT_W-1:0] slot_q;
  logic [LANES-1:0] part_q;  // non-final part: save the absorb state
  logic [LANES-1:0] sqz_job_q;  // squeeze part: restore a squeeze-phase context
  logic [LANES-1:0] save_sqz_q;  // save the squeeze state after the output
  logic [LANES-1:0] mac_q;  // HMAC or KMAC
  logic [LANES-1:0] kmac_q;
  logic [LANES-1:0] pass_q;  // CHAIN or TREE
  logic [LANES-1:0] tree_q;
  logic [LANES-1:0] cts_q;  // the job uses the chain and tree sequencer
  logic [LANES-1:0] outer_q;  // HMAC: the lane starts the outer pass
  logic [LANES-1:0] src_cts_q;  // the padding unit takes the lane's message from the cts
  logic [LANES-1:0] mid_q;  // CORE_INIT from the midstate store
  logic [LANES-1:0] fb_pass_q;  // the pass's DIGEST feeds back to the cts
  logic [LANES-1:0] sqz_used;  // squeeze part: the saved block is used up
  logic [LANES-1:0] rem_more;
  logic [LANES-1:0] final_gnt;  // the job's last output DIGEST is granted
  logic [LANES-1:0] digest_gnt;  // an output or feedback DIGEST is granted
  logic [LANES-1:0] to_outer;  // the lane goes to the HMAC outer pass
  logic [LANES-1:0] save_ok;  // the lane's save is complete
  logic [LANES-1:0] out_begin;  // the lane enters its output
  logic [LANES-1:0] in_start;
  logic [LANES-1:0] in_pass;
  logic [LANES-1:0] in_absorb;
  logic [LANES-1:0] in_save;

  // Lane state transitions (hce_cluster_state)
  logic [LANES-1:0] rst_ok;
  logic [LANES-1:0] key_ok;
  logic [LANES-1:0] to_status;  // the lane enters LS_STATUS
  logic [LANES-1:0] status_req;
  logic [LANES-1:0] status_end;  // the lane leaves LS_STATUS

  // Kept context of a lane (residency)
  logic [LANES-1:0] cm_match;  // the accepted job fits the kept context
  logic [LANES-1:0] cm_key_bad;  // a resident MAC part names another key
  logic [LANES-1:0] cm_wide;  // kept context uses both halves (64-bit SHA-2 or Keccak)

  // Padding starts after the accept cycle and pass grants (hce_cluster_grant)
  logic [LANES-1:0] start_gnt;
  logic [LANES-1:0] pass_gnt;
  logic late_busy;
  hce_pad_job_t [LANES-1:0] late_job;  // framing of the lane's later start

  // Midstate check (hce_cluster_grant)
  logic [LANES-1:0] mid_kill;  // a PASS_INIT_MID descriptor's midstate ends the job
  logic [LANES-1:0][15:0] mid_detail;
  hce_cts_pass_t [LANES-1:0] pass_eff;  // the descriptor as the lane takes it

  // Kill events (hce_cluster_evt)
  logic [LANES-1:0] kill_evt;
  // CHAIN midstate kept on the core across jobs
  hce_cts_job_t job_cts_job;
  logic mid_kept;
  logic mid_hold;  // the offered job waits for the release of the kept midstate
  logic mid_rel_req;  // lane 0 sends the release CORE_CLEAR
  logic mid_keep_gnt;  // lane 0's CORE_CLEAR with mid granted
  logic mid_zero_gnt;  // a CORE_CLEAR of both halves without mid granted
  logic job_ready_raw;
  logic [LANES-1:0] own_gnt;  // lane grants of the lanes' own commands
  logic [LANES-1:0] chain_wide;  // the lane runs a SHA-384/512 or Keccak CHAIN job
  // Not used: lane 1's wide-CHAIN bit (the kept midstate is lane 0's).
  logic unused_chain_wide;

  assign unused_chain_wide = ^chain_wide[LANES-1:1];

  // Status
  logic [LANES-1:0] status_gnt;

  function automatic logic [LANES-1:0] lane_mask_of(hce_alg_e alg, int unsigned lane);
    return alg_is_sha256_family(alg) ? (LANES'(1) << lane) : LANES'(1);
  endfunction

  // -----------------------------------------------------------------------------------------
  // Accept, job decode, job fields, current pass, output position and kept-context metadata
  // -----------------------------------------------------------------------------------------
  hce_cluster_job #(
      .FEATURES (FEATURES),
      .TREE_JOBS(TREE_JOBS)
  ) u_job (
      .clk_i             (clk_i),
      .job_valid_i       (job_valid_i && !mid_hold),
      .job_ready_o       (job_ready_raw),
      .job_i             (job_i),
      .lane_busy_i       (lane_busy_o),
      .lane_sha256_i     (lane_sha256_o),
      .late_busy_i       (late_busy),
      .job_accept_o      (job_accept),
      .own_accept_o      (own_accept),
      .lane_accept_o     (lane_accept),
      .job_resident_o    (job_resident),
      .dec_pairs_o       (dec_pairs),
      .dec_tree_pair_o   (dec_tree_pair),
      .dec_supported_o   (dec_supported),
      .dec_cont_o        (dec_cont),
      .dec_mac_o         (dec_mac),
      .dec_pass_o        (dec_pass),
      .dec_pad_start_o   (dec_pad_start),
      .dec_pad_job_o     (dec_pad_job),
      .ctrl_seq_start_o  (ctrl_seq_start_o),
      .ctrl_seq_job_o    (ctrl_seq_job_o),
      .ctrl_cts_start_o  (ctrl_cts_start_o),
      .ctrl_cts_job_o    (job_cts_job),
      .ctrl_key_acquire_o(ctrl_key_acquire_o),
      .ctrl_key_slot_o   (ctrl_key_slot_o),
      .ctrl_key_jop_o    (ctrl_key_jop_o),
      .ctrl_key_alg_o    (ctrl_key_alg_o),
      .lane_in_pass_i    (in_pass),
      .lane_in_save_i    (in_save),
      .lane_init_done_i  (init_done_q),
      .lane_outer_i      (outer_q),
      .lane_to_output_i  (out_begin),
      .lane_to_outer_i   (to_outer),
      .lane_digest_gnt_i (digest_gnt),
      .lane_start_gnt_i  (start_gnt),
      .lane_pass_gnt_i   (pass_gnt),
      .lane_rst_ok_i     (rst_ok),
      .lane_save_ok_i    (save_ok),
      .cts_ctrl_pass_i   (pass_eff),
      .key_ok_i          (key_ok),
      .key_ctrl_rsp_len_i(key_ctrl_rsp_len_i),
      .key_ctrl_rsp_gen_i(key_ctrl_rsp_gen_i),
      .ctx_lane_meta_i   (ctx_lane_meta_i),
      .job_id_o          (job_id_q),
      .job_alg_o         (alg_q),
      .job_slot_o        (slot_q),
      .job_part_o        (part_q),
      .job_sqz_o         (sqz_job_q),
      .job_save_sqz_o    (save_sqz_q),
      .job_mac_o         (mac_q),
      .job_kmac_o        (kmac_q),
      .job_pass_o        (pass_q),
      .job_tree_o        (tree_q),
      .job_cts_o         (cts_q),
      .job_src_cts_o     (src_cts_q),
      .job_mid_o         (mid_q),
      .job_fb_pass_o     (fb_pass_q),
      .pos_used_o        (sqz_used),
      .pos_more_o        (rem_more),
      .pos_final_gnt_o   (final_gnt),
      .lane_sqz_cmd_o    (lane_sqz_cmd_o),
      .late_job_o        (late_job),
      .lane_ctx_o        (lane_ctx_o),
      .cm_match_o        (cm_match),
      .cm_key_bad_o      (cm_key_bad),
      .cm_wide_o         (cm_wide)
  );

  // -----------------------------------------------------------------------------------------
  // Lane state machines and their flags
  // -----------------------------------------------------------------------------------------
  hce_cluster_state u_state (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .job_accept_i         (job_accept),
      .lane_accept_i        (lane_accept),
      .job_resident_i       (job_resident),
      .dec_pairs_i          (dec_pairs),
      .dec_tree_pair_i      (dec_tree_pair),
      .dec_supported_i      (dec_supported),
      .dec_cont_i           (dec_cont),
      .dec_mac_i            (dec_mac),
      .dec_pass_i           (dec_pass),
      .job_part_i           (part_q),
      .job_sqz_i            (sqz_job_q),
      .job_save_sqz_i       (save_sqz_q),
      .job_pass_i           (pass_q),
      .job_cts_i            (cts_q),
      .job_fb_pass_i        (fb_pass_q),
      .pos_used_i           (sqz_used),
      .pos_more_i           (rem_more),
      .pos_final_gnt_i      (final_gnt),
      .cm_match_i           (cm_match),
      .cm_key_bad_i         (cm_key_bad),
      .cm_wide_i            (cm_wide),
      .start_gnt_i          (start_gnt),
      .pass_gnt_i           (pass_gnt),
      .pass_eff_i           (pass_eff),
      .kill_evt_i           (kill_evt),
      .status_gnt_i         (status_gnt),
      .lane_gnt_i           (own_gnt),
      .lane_digest_i        (lane_digest_o),
      .lane_blk_gnt_i       (lane_blk_gnt_i),
      .lane_untaken_i       (lane_untaken_i),
      .lane_sqz_idle_i      (lane_sqz_idle_i),
      .pad_ctrl_blk_final_i (pad_ctrl_blk_final_i),
      .pad_ctrl_idle_i      (pad_ctrl_idle_i),
      .seq_ctrl_idle_i      (seq_ctrl_idle_i),
      .key_ctrl_idle_i      (key_ctrl_idle_i),
      .key_ctrl_rsp_valid_i (key_ctrl_rsp_valid_i),
      .key_ctrl_rsp_status_i(key_ctrl_rsp_status_i),
      .cts_ctrl_pass_i      (cts_ctrl_pass_i),
      .cts_ctrl_done_i      (cts_ctrl_done_i),
      .cts_ctrl_idle_i      (cts_ctrl_idle_i),
      .ctx_lane_done_i      (ctx_lane_done_i),
      .ctx_lane_res_i       (ctx_lane_res_i),
      .smp_ctrl_full_i      (smp_ctrl_full_i),
      .lane_state_o         (ls_q),
      .lane_flags_o         (lf_q),
      .rst_ok_o             (rst_ok),
      .key_ok_o             (key_ok),
      .save_ok_o            (save_ok),
      .out_begin_o          (out_begin),
      .to_outer_o           (to_outer),
      .to_status_o          (to_status),
      .status_req_o         (status_req),
      .status_end_o         (status_end)
  );

  for (genvar l = 0; l < LANES; l++) begin : gen_lane_out
    assign init_done_q[l] = lf_q[l].init_done;
    assign rst_done_q[l] = lf_q[l].rst_done;
    assign need_permute_q[l] = lf_q[l].need_permute;
    assign kill_q[l] = lf_q[l].kill;
    assign saved_q[l] = lf_q[l].saved;
    assign key_wait_q[l] = lf_q[l].key_wait;
    assign bbp_q[l] = lf_q[l].bbp;
    assign outer_q[l] = lf_q[l].outer;
    assign tpair_q[l] = lf_q[l].tpair;
    assign res_bad_q[l] = lf_q[l].res_bad;
    assign lane_busy_o[l] = (ls_q[l] != LS_IDLE);
    assign lane_sha256_o[l] = (ls_q[l] != LS_IDLE) && alg_is_sha256_family(
        alg_q[l]
    ) && !tpair_q[l] && !kmac_q[l];
  end

  // -----------------------------------------------------------------------------------------
  // Padding starts and pass grants of running lanes, midstate check of their passes
  // -----------------------------------------------------------------------------------------
  hce_cluster_grant u_grant (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .lane_accept_i        (lane_accept),
      .lane_start_i         (in_start),
      .lane_in_pass_i       (in_pass),
      .lane_kill_i          (kill_q),
      .lane_key_wait_i      (key_wait_q),
      .lane_sqz_job_i       (sqz_job_q),
      .lane_kill_evt_i      (kill_evt),
      .lane_late_job_i      (late_job),
      .dec_pad_start_i      (dec_pad_start),
      .own_accept_i         (own_accept),
      .dec_pad_job_i        (dec_pad_job),
      .pad_ctrl_idle_i      (pad_ctrl_idle_i),
      .lane_untaken_i       (lane_untaken_i),
      .ctrl_pad_start_o     (ctrl_pad_start_o),
      .ctrl_pad_job_o       (ctrl_pad_job_o),
      .ctrl_key_fetch_o     (ctrl_key_fetch_o),
      .cts_ctrl_pass_valid_i(cts_ctrl_pass_valid_i),
      .cts_ctrl_pass_i      (cts_ctrl_pass_i),
      .core_ctrl_mid_bad_i  (core_ctrl_mid_bad_i),
      .core_ctrl_mid_multi_i(core_ctrl_mid_multi_i),
      .core_ctrl_mid_grp_i  (core_ctrl_mid_grp_i),
      .core_ctrl_mid_word_i (core_ctrl_mid_word_i),
      .mid_evt_o            (mid_evt_o),
      .start_gnt_o          (start_gnt),
      .pass_gnt_o           (pass_gnt),
      .late_busy_o          (late_busy),
      .pass_eff_o           (pass_eff),
      .mid_kill_o           (mid_kill),
      .mid_detail_o         (mid_detail)
  );

  assign ctrl_cts_pass_ready_o = pass_gnt;
  assign ctrl_pad_src_cts_o = src_cts_q;
  assign ctrl_cts_tree_o = tree_q;

  // -----------------------------------------------------------------------------------------
  // Kill events, status, detail and retry bit of each lane, STATUS words and parity event
  // -----------------------------------------------------------------------------------------
  hce_cluster_evt u_evt (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .abort_i                (abort_i),
      .seq_ctrl_poison_i      (seq_ctrl_poison_i),
      .seq_ctrl_bus_err_i     (seq_ctrl_bus_err_i),
      .core_ctrl_par_err_i    (core_ctrl_par_err_i),
      .core_ctrl_par_grp_i    (core_ctrl_par_grp_i),
      .core_ctrl_par_lane_i   (core_ctrl_par_lane_i),
      .core_ctrl_par_multi_i  (core_ctrl_par_multi_i),
      .cts_ctrl_err_i         (cts_ctrl_err_i),
      .cts_ctrl_err_status_i  (cts_ctrl_err_status_i),
      .cts_ctrl_err_detail_i  (cts_ctrl_err_detail_i),
      .key_ctrl_rsp_valid_i   (key_ctrl_rsp_valid_i),
      .key_ctrl_rsp_status_i  (key_ctrl_rsp_status_i),
      .key_ctrl_zeroized_i    (key_ctrl_zeroized_i),
      .key_ctrl_ecc_i         (key_ctrl_ecc_i),
      .ctx_lane_done_i        (ctx_lane_done_i),
      .ctx_lane_res_i         (ctx_lane_res_i),
      .ctx_lane_lock_i        (ctx_lane_lock_i),
      .lane_mid_kill_i        (mid_kill),
      .lane_mid_detail_i      (mid_detail),
      .lane_accept_i          (lane_accept),
      .job_retry_i            (job_i.retry),
      .dec_supported_i        (dec_supported),
      .lane_busy_i            (lane_busy_o),
      .lane_absorb_i          (in_absorb),
      .lane_kill_i            (kill_q),
      .lane_saved_i           (saved_q),
      .lane_res_bad_i         (res_bad_q),
      .lane_rst_done_i        (rst_done_q),
      .lane1_partner_i        (lf_q[1].partner),
      .lane_slot_i            (slot_q),
      .lane_job_id_i          (job_id_q),
      .lane_status_req_i      (status_req),
      .lane_status_gnt_o      (status_gnt),
      .kill_evt_o             (kill_evt),
      .par_evt_o              (par_evt_o),
      .ctrl_out_status_valid_o(ctrl_out_status_valid_o),
      .out_ctrl_status_ready_i(out_ctrl_status_ready_i),
      .ctrl_out_status_o      (ctrl_out_status_o)
  );

  assign ctrl_seq_kill_o = kill_evt;

  // A SHA-384/512 or Keccak CHAIN job may start from the midstate that an earlier CHAIN job of
  // its slot left in the core's midstate store (hce_cluster_midtag); its pass 0 then needs no
  // restore. A kept store is zeroed by a release CORE_CLEAR of lane 0 before any other job
  // runs, or after an idle without a successor (cluster page, Release of the kept midstate).
  hce_cluster_midtag u_midtag (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .job_op_i    (job_i.op),
      .job_alg_i   (job_i.alg),
      .job_slot_i  (job_i.ctx_slot),
      .job_res_i   (job_i.ctx_resident),
      .job_valid_i (job_valid_i),
      .job_accept_i(job_accept),
      .mid_kept_o  (mid_kept),
      .hold_o      (mid_hold),
      .lanes_idle_i(lane_busy_o == '0),
      .keep_gnt_i  (mid_keep_gnt),
      .zero_gnt_i  (mid_zero_gnt),
      .rel_req_o   (mid_rel_req),
      .held_o      (mid_held_o),
      .rst_ok_i    (rst_ok[0]),
      .chain_wide_i(chain_wide[0]),
      .slot_i      (slot_q[0]),
      .alg_i       (alg_q[0]),
      .kill_i      (kill_evt[0])
  );

  assign job_ready_o = job_ready_raw && !mid_hold;
  // The release clear is lane 0's request while both lanes are idle: its grant is not one of
  // lane 0's own commands.
  assign own_gnt = lane_gnt_i & ~(LANES'(mid_rel_req));
  assign mid_keep_gnt = own_gnt[0] && (ls_q[0] == LS_CLEAR) && lane_cmd_o[0].mid;
  assign mid_zero_gnt = lane_gnt_i[0] && (mid_rel_req || ((ls_q[0] == LS_CLEAR) &&
      !lane_cmd_o[0].mid && (lane_cmd_o[0].lane_mask == '1)));

  always_comb begin
    ctrl_cts_job_o          = job_cts_job;
    ctrl_cts_job_o.mid_kept = mid_kept;
  end
  assign ctrl_pad_flush_o  = kill_evt;
  assign ctrl_core_abort_o = kill_evt;
  assign lane_drop_o       = kill_q | kill_evt;
  assign lane_kill_o       = kill_q | kill_evt;
  // The chain and tree sequencer drops the job on a kill and at its end.
  assign ctrl_cts_kill_o   = (kill_evt | status_end) & cts_q;

  // -----------------------------------------------------------------------------------------
  // Core commands, squeeze commands and context requests of each lane
  // -----------------------------------------------------------------------------------------
  for (genvar l = 0; l < LANES; l++) begin : gen_req
    always_comb begin
      lane_req_o[l]           = 1'b0;
      lane_digest_o[l]        = 1'b0;
      lane_cmd_o[l]           = '0;
      lane_cmd_o[l].alg       = alg_q[l];
      lane_cmd_o[l].lane_mask = lane_mask_of(alg_q[l], l);
      case (ls_q[l])
        LS_ABSORB: begin
          lane_req_o[l]    = !init_done_q[l] && !kill_q[l];
          lane_cmd_o[l].op = CORE_INIT;
          lane_cmd_o[l].mid = mid_q[l];
        end
        LS_OUTPUT: begin
          // SAMPLE: once the sampler has N coefficients, no further PERMUTE or DIGEST.
          lane_req_o[l] = !kill_q[l] && !smp_ctrl_full_i[l];
          if (need_permute_q[l]) begin
            lane_cmd_o[l].op = CORE_PERMUTE;
          end else begin
            lane_digest_o[l] = 1'b1;
            lane_cmd_o[l].op = CORE_DIGEST;
          end
        end
        LS_CLEAR: begin
          // The core zeroes only the halves in the mask: a 64-bit or Keccak job owns both,
          // a SHA-224/256 job its own, so the other lane's job is not touched.
          lane_req_o[l]    = 1'b1;
          lane_cmd_o[l].op = CORE_CLEAR;
          if (!alg_is_sha256_family(alg_q[l])) begin
            lane_cmd_o[l].lane_mask = '1;
          end
          // A SHA-384/512 or Keccak CHAIN job that ends normally keeps the midstate store for
          // the next CHAIN job of its slot (mid set: the core zeroes everything else).
          lane_cmd_o[l].mid = pass_q[l] && !tree_q[l] && !alg_is_sha256_family(alg_q[l]) &&
              !kill_q[l] && !kill_evt[l];
        end
        default: ;
      endcase
      // Release of the kept midstate (lane 0, both lanes idle): the whole core and the
      // midstate store are zeroed.
      if ((l == 0) && mid_rel_req) begin
        lane_req_o[l]           = 1'b1;
        lane_cmd_o[l].op        = CORE_CLEAR;
        lane_cmd_o[l].lane_mask = '1;
        lane_cmd_o[l].mid       = 1'b0;
      end
    end

    assign digest_gnt[l] = (ls_q[l] == LS_OUTPUT) && lane_gnt_i[l] && lane_digest_o[l];

    assign lane_absorbing_o[l] = (ls_q[l] == LS_ABSORB) && init_done_q[l] && rst_done_q[l] &&
        !kill_q[l] && !sqz_job_q[l];
    // Between two passes of a CHAIN/TREE job or before the HMAC outer pass: the lane's next
    // block comes soon (the issue unit holds the other lane's block a little for it).
    // A TREE lane waiting for a pass joins only while the tree sequencer has one due for it.
    assign lane_joining_o[l] = !kill_q[l] && (((ls_q[l] == LS_OUTPUT) && fb_pass_q[l]) ||
        ((ls_q[l] == LS_PASS) && (!tree_q[l] || cts_ctrl_join_i[l])) ||
        ((ls_q[l] == LS_START) && outer_q[l]) ||
        ((ls_q[l] == LS_ABSORB) && !lane_absorbing_o[l] && (pass_q[l] || src_cts_q[l])));
    assign lane_waits_o[l] = pass_q[l];
    assign lane_alg_o[l] = alg_q[l];
    // The padding waits for the whole midstate restore (see the cluster page, Padding during a
    // midstate restore).
    assign chain_wide[l] = pass_q[l] && !tree_q[l] && !alg_is_sha256_family(alg_q[l]);
    assign lane_pad_wait_o[l] = (ls_q[l] == LS_ABSORB) && !rst_done_q[l];
    // The block of a bb_patch pass is ready once its CORE_INIT is granted (absorbing).
    assign lane_bb_patch_o[l] = (ls_q[l] == LS_ABSORB) && bbp_q[l];
    assign lane_rst_req_o[l] = (ls_q[l] == LS_ABSORB) && init_done_q[l] && !rst_done_q[l] &&
        !kill_q[l] && !res_bad_q[l];
    // A squeeze-phase save waits until the output of the part has drained, so an abort
    // during the output still ends the job (and the save's first write comes after the last
    // DATA word).
    assign lane_save_req_o[l] = (ls_q[l] == LS_SAVE) && !kill_q[l] && lane_sqz_idle_i[l];

    assign in_start[l] = (ls_q[l] == LS_START);
    assign in_pass[l] = (ls_q[l] == LS_PASS);
    assign in_absorb[l] = (ls_q[l] == LS_ABSORB);
    assign in_save[l] = (ls_q[l] == LS_SAVE);

    // The key is held until the job's last output DIGEST is granted, or its STATUS.
    assign ctrl_key_end_o[l] = mac_q[l] && (final_gnt[l] || to_status[l]);
  end



endmodule
