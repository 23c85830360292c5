// hce_cluster_lanes: cluster controller of one core cluster: lane control (hce_cluster_ctrl),
//            command issue (hce_cluster_issue) and save/restore engine (hce_cluster_ctx).
// Function : accepts the jobs of both lanes and runs them pass by pass; the lane requests go
//            to the issue unit (core and squeeze commands, padding holds) and to the
//            save/restore engine (context-store port, the core's save/restore port, the
//            padding unit's session words). Wiring only: the logic is in the three units.
// Latency  : that of the units (see their headers); no register of its own.
// Handshake: valid/ready on job, core command, squeeze command, status words, pass descriptors
//            and context-store requests; context-store responses without ready (one per READ,
//            in order); key answers and core reports are registered levels and pulses.
module hce_cluster_lanes
  import hce_pkg::*;
  import hce_cluster_pkg::*;
#(
    parameter logic        [31:0] FEATURES  = HCE_FEATURES,  // FEAT_* bits: functions run
    parameter int unsigned        TREE_JOBS = 1              // tree contexts per core (1 or 2)
) (
    input  logic                          clk_i,                    // eclk (cluster)
    input  logic                          rst_ni,                   // low
    // Jobs from the dispatcher, abort
    input  logic                          job_valid_i,              // offered
    output logic                          job_ready_o,              // taken
    input  hce_core_job_t                 job_i,                    // job
    output logic             [ LANES-1:0] lane_busy_o,              // has a job
    output logic             [ LANES-1:0] lane_sha256_o,            // pairable
    input  logic             [ LANES-1:0] abort_i,                  // ABORTED
    // Sequencer
    output logic             [ LANES-1:0] ctrl_seq_start_o,         // starts
    output hce_seq_job_t                  ctrl_seq_job_o,           // segments
    output logic             [ LANES-1:0] ctrl_seq_kill_o,          // drain
    input  logic             [ LANES-1:0] seq_ctrl_idle_i,          // quiet
    input  logic             [ LANES-1:0] seq_ctrl_poison_i,        // poisoned
    input  logic             [ LANES-1:0] seq_ctrl_bus_err_i,       // ... bus error
    // Padding unit
    output logic             [ LANES-1:0] ctrl_pad_start_o,         // starts
    output hce_pad_job_t                  ctrl_pad_job_o,           // framing
    output logic             [ LANES-1:0] ctrl_pad_flush_o,         // drop the job
    output logic             [ LANES-1:0] ctrl_pad_src_cts_o,       // message: cts
    output logic             [ LANES-1:0] ctrl_pad_taken_o,         // block captured
    output logic             [ LANES-1:0] ctrl_pad_hold_o,          // half in use
    input  logic             [ LANES-1:0] pad_ctrl_blk_ready_i,     // block complete
    input  logic             [ LANES-1:0] pad_ctrl_blk_final_i,     // ... the last
    input  logic             [ LANES-1:0] pad_ctrl_idle_i,          // all written
    input  hce_pad_sess_t    [ LANES-1:0] pad_ctx_sess_i,           // session words
    output logic                          ctx_pad_rs_valid_o,       // restore write
    output hce_pad_rs_t                   ctx_pad_rs_o,             // ... word
    // Chain and tree sequencer
    output logic             [ LANES-1:0] ctrl_cts_start_o,         // starts
    output hce_cts_job_t                  ctrl_cts_job_o,           // its job
    output logic             [ LANES-1:0] ctrl_cts_kill_o,          // job ends
    output logic             [ LANES-1:0] ctrl_cts_tree_o,          // TREE job
    input  logic             [ LANES-1:0] cts_ctrl_pass_valid_i,    // pass offered
    output logic             [ LANES-1:0] ctrl_cts_pass_ready_o,    // ... taken
    input  hce_cts_pass_t    [ LANES-1:0] cts_ctrl_pass_i,          // ... descriptor
    input  logic             [ LANES-1:0] cts_ctrl_done_i,          // one-leaf root sent
    input  logic             [ LANES-1:0] cts_ctrl_idle_i,          // nothing in flight
    input  logic             [ LANES-1:0] cts_ctrl_join_i,          // pass due (TREE)
    input  hce_cl_cts_err_t               cts_ctrl_err_i,           // errors (u_msk)
    // Key-store port
    output hce_cl_key_req_t               ctrl_key_o,               // requests
    input  hce_cl_key_ans_t               key_ctrl_i,               // answers
    // Core
    output logic                          ctrl_core_cmd_valid_o,    // command offered
    input  logic                          core_ctrl_cmd_ready_i,    // ... taken
    output hce_core_cmd_t                 ctrl_core_cmd_o,          // ... command
    input  logic                          core_ctrl_bb_taken_i,     // buffer captured
    input  logic                          core_ctrl_busy_i,         // core running
    output logic             [ LANES-1:0] ctrl_core_abort_o,        // drop the update
    input  hce_cl_core_rpt_t              core_ctrl_rpt_i,          // parity reports
    output hce_cl_st_port_t               ctx_core_st_o,            // save/restore port
    input  logic             [WORD_W-1:0] core_ctx_rd_data_i,       // ... read data
    output logic                          core_idle_o,              // no command left
    // Squeeze path
    output logic                          ctrl_sqz_cmd_valid_o,     // command offered
    input  logic                          sqz_ctrl_cmd_ready_i,     // ... taken
    output hce_sqz_cmd_t                  ctrl_sqz_cmd_o,           // ... command
    input  logic                          sqz_ctrl_done_i,          // ... done
    output logic                          ctrl_out_sqz_drop_o,      // drop its words
    output logic             [ LANES-1:0] lane_sqz_idle_o,          // commands done
    input  logic             [ LANES-1:0] ctrl_sqz_idle_i,          // squeeze path idle
    input  logic             [ LANES-1:0] smp_ctrl_full_i,          // sampler full
    output logic             [ LANES-1:0] lane_kill_o,              // job killed
    // Context store
    output logic                          ctx_req_valid_o,          // request offered
    input  logic                          ctx_req_ready_i,          // ... taken
    output hce_ctx_req_t                  ctx_req_o,                // ... request
    input  logic                          ctx_rsp_valid_i,          // READ response
    input  hce_ctx_rsp_t                  ctx_rsp_i,                // ... payload
    output logic                          ctx_idle_o,               // engine idle
    // RAS events
    output hce_ecc_evt_t                  par_evt_o,                // state-bank parity
    output hce_ecc_evt_t                  mid_evt_o,                // midstate parity
    // Status words to the output mux, one register per lane
    output logic             [ LANES-1:0] ctrl_out_status_valid_o,  // offered
    input  logic             [ LANES-1:0] out_ctrl_status_ready_i,  // taken
    output hce_out_word_t    [ LANES-1:0] ctrl_out_status_o,        // words
    // Idle clock gating
    output logic                          mid_held_o                // kept midstate held
);

  // Lane control <-> issue unit
  logic              [LANES-1:0] lane_req;
  hce_core_cmd_t     [LANES-1:0] lane_cmd;
  logic              [LANES-1:0] lane_digest;
  hce_sqz_cmd_t      [LANES-1:0] lane_sqz_cmd;
  logic              [LANES-1:0] lane_gnt;
  logic              [LANES-1:0] lane_absorbing;
  logic              [LANES-1:0] lane_joining;
  logic              [LANES-1:0] lane_waits;
  hce_alg_e          [LANES-1:0] lane_alg;
  logic              [LANES-1:0] lane_blk_gnt;
  logic              [LANES-1:0] lane_untaken;
  logic              [LANES-1:0] lane_bb_patch;
  logic              [LANES-1:0] issue_blk_ready;
  logic              [LANES-1:0] lane_pad_wait;  // a restore holds the lane's padding
  logic              [LANES-1:0] lane_drop;  // the lane's squeeze words are dropped (kill)
  // Lane control <-> save/restore engine
  logic              [LANES-1:0] lane_save_req;
  logic              [LANES-1:0] lane_rst_req;
  hce_ctx_lane_req_t [LANES-1:0] lane_ctx;
  logic              [LANES-1:0] ctx_lane_done;
  hce_ctx_res_e                  ctx_lane_res;
  hce_ctx_meta_t                 ctx_lane_meta;
  logic              [LANES-1:0] ctx_lane_lock;
  logic                          ctx_core_req;

  hce_cluster_ctrl #(
      .FEATURES (FEATURES),
      .TREE_JOBS(TREE_JOBS)
  ) u_ctrl (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .job_valid_i            (job_valid_i),
      .job_ready_o            (job_ready_o),
      .job_i                  (job_i),
      .lane_busy_o            (lane_busy_o),
      .lane_sha256_o          (lane_sha256_o),
      .abort_i                (abort_i),
      .ctrl_seq_start_o       (ctrl_seq_start_o),
      .ctrl_seq_job_o         (ctrl_seq_job_o),
      .ctrl_seq_kill_o        (ctrl_seq_kill_o),
      .seq_ctrl_idle_i        (seq_ctrl_idle_i),
      .seq_ctrl_poison_i      (seq_ctrl_poison_i),
      .seq_ctrl_bus_err_i     (seq_ctrl_bus_err_i),
      .ctrl_pad_start_o       (ctrl_pad_start_o),
      .ctrl_pad_job_o         (ctrl_pad_job_o),
      .ctrl_pad_flush_o       (ctrl_pad_flush_o),
      .ctrl_pad_src_cts_o     (ctrl_pad_src_cts_o),
      .pad_ctrl_blk_final_i   (pad_ctrl_blk_final_i),
      .pad_ctrl_idle_i        (pad_ctrl_idle_i),
      .ctrl_cts_start_o       (ctrl_cts_start_o),
      .ctrl_cts_job_o         (ctrl_cts_job_o),
      .ctrl_cts_kill_o        (ctrl_cts_kill_o),
      .ctrl_cts_tree_o        (ctrl_cts_tree_o),
      .cts_ctrl_pass_valid_i  (cts_ctrl_pass_valid_i),
      .ctrl_cts_pass_ready_o  (ctrl_cts_pass_ready_o),
      .cts_ctrl_pass_i        (cts_ctrl_pass_i),
      .cts_ctrl_done_i        (cts_ctrl_done_i),
      .cts_ctrl_err_i         (cts_ctrl_err_i.err),
      .cts_ctrl_err_status_i  (cts_ctrl_err_i.err_status),
      .cts_ctrl_err_detail_i  (cts_ctrl_err_i.err_detail),
      .cts_ctrl_idle_i        (cts_ctrl_idle_i),
      .cts_ctrl_join_i        (cts_ctrl_join_i),
      .ctrl_key_acquire_o     (ctrl_key_o.acquire),
      .ctrl_key_slot_o        (ctrl_key_o.slot),
      .ctrl_key_jop_o         (ctrl_key_o.jop),
      .ctrl_key_alg_o         (ctrl_key_o.alg),
      .ctrl_key_fetch_o       (ctrl_key_o.fetch),
      .ctrl_key_end_o         (ctrl_key_o.free),
      .key_ctrl_rsp_valid_i   (key_ctrl_i.rsp_valid),
      .key_ctrl_rsp_status_i  (key_ctrl_i.rsp_status),
      .key_ctrl_rsp_len_i     (key_ctrl_i.rsp_len),
      .key_ctrl_rsp_gen_i     (key_ctrl_i.rsp_gen),
      .key_ctrl_zeroized_i    (key_ctrl_i.zeroized),
      .key_ctrl_ecc_i         (key_ctrl_i.ecc),
      .key_ctrl_idle_i        (key_ctrl_i.idle),
      .lane_req_o             (lane_req),
      .lane_cmd_o             (lane_cmd),
      .lane_digest_o          (lane_digest),
      .lane_sqz_cmd_o         (lane_sqz_cmd),
      .lane_gnt_i             (lane_gnt),
      .lane_absorbing_o       (lane_absorbing),
      .lane_joining_o         (lane_joining),
      .lane_waits_o           (lane_waits),
      .lane_alg_o             (lane_alg),
      .lane_drop_o            (lane_drop),
      .lane_blk_gnt_i         (lane_blk_gnt),
      .lane_untaken_i         (lane_untaken),
      .lane_sqz_idle_i        (ctrl_sqz_idle_i),
      .lane_pad_wait_o        (lane_pad_wait),
      .lane_bb_patch_o        (lane_bb_patch),
      .lane_save_req_o        (lane_save_req),
      .lane_rst_req_o         (lane_rst_req),
      .lane_ctx_o             (lane_ctx),
      .lane_kill_o            (lane_kill_o),
      .ctx_lane_done_i        (ctx_lane_done),
      .ctx_lane_res_i         (ctx_lane_res),
      .ctx_lane_meta_i        (ctx_lane_meta),
      .ctx_lane_lock_i        (ctx_lane_lock),
      .ctrl_core_abort_o      (ctrl_core_abort_o),
      .core_ctrl_par_err_i    (core_ctrl_rpt_i.par_err),
      .core_ctrl_par_grp_i    (core_ctrl_rpt_i.par_grp),
      .core_ctrl_par_lane_i   (core_ctrl_rpt_i.par_lane),
      .core_ctrl_par_multi_i  (core_ctrl_rpt_i.par_multi),
      .par_evt_o              (par_evt_o),
      .core_ctrl_mid_bad_i    (core_ctrl_rpt_i.mid_bad),
      .core_ctrl_mid_multi_i  (core_ctrl_rpt_i.mid_multi),
      .core_ctrl_mid_grp_i    (core_ctrl_rpt_i.mid_grp),
      .core_ctrl_mid_word_i   (core_ctrl_rpt_i.mid_word),
      .mid_evt_o              (mid_evt_o),
      .ctrl_out_status_valid_o(ctrl_out_status_valid_o),
      .out_ctrl_status_ready_i(out_ctrl_status_ready_i),
      .ctrl_out_status_o      (ctrl_out_status_o),
      .smp_ctrl_full_i        (smp_ctrl_full_i),
      .mid_held_o             (mid_held_o)
  );

  // A lane's block is ready when the padding unit completed it, or, for a bb_patch pass of a
  // SHA-224/256 CHAIN job, once the pass's CORE_INIT (which patches the image) is granted.
  assign issue_blk_ready = pad_ctrl_blk_ready_i | lane_bb_patch;

  hce_cluster_issue u_issue (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .lane_req_i           (lane_req),
      .lane_cmd_i           (lane_cmd),
      .lane_digest_i        (lane_digest),
      .lane_sqz_cmd_i       (lane_sqz_cmd),
      .lane_gnt_o           (lane_gnt),
      .lane_absorbing_i     (lane_absorbing),
      .lane_joining_i       (lane_joining),
      .lane_waits_i         (lane_waits),
      .lane_alg_i           (lane_alg),
      .lane_drop_i          (lane_drop),
      .lane_blk_gnt_o       (lane_blk_gnt),
      .lane_untaken_o       (lane_untaken),
      .lane_sqz_idle_o      (lane_sqz_idle_o),
      .lane_pad_wait_i      (lane_pad_wait),
      .ctx_core_req_i       (ctx_core_req),
      .core_idle_o          (core_idle_o),
      .pad_blk_ready_i      (issue_blk_ready),
      .ctrl_pad_taken_o     (ctrl_pad_taken_o),
      .ctrl_pad_hold_o      (ctrl_pad_hold_o),
      .ctrl_core_cmd_valid_o(ctrl_core_cmd_valid_o),
      .core_ctrl_cmd_ready_i(core_ctrl_cmd_ready_i),
      .ctrl_core_cmd_o      (ctrl_core_cmd_o),
      .core_ctrl_bb_taken_i (core_ctrl_bb_taken_i),
      .core_ctrl_busy_i     (core_ctrl_busy_i),
      .ctrl_sqz_cmd_valid_o (ctrl_sqz_cmd_valid_o),
      .sqz_ctrl_cmd_ready_i (sqz_ctrl_cmd_ready_i),
      .ctrl_sqz_cmd_o       (ctrl_sqz_cmd_o),
      .sqz_ctrl_done_i      (sqz_ctrl_done_i),
      .ctrl_out_sqz_drop_o  (ctrl_out_sqz_drop_o)
  );

  hce_cluster_ctx u_ctx (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .lane_save_req_i   (lane_save_req),
      .lane_rst_req_i    (lane_rst_req),
      .lane_ctx_i        (lane_ctx),
      .lane_kill_i       (lane_kill_o),
      .ctx_lane_done_o   (ctx_lane_done),
      .ctx_lane_res_o    (ctx_lane_res),
      .ctx_lane_meta_o   (ctx_lane_meta),
      .ctx_lane_lock_o   (ctx_lane_lock),
      .ctx_core_req_o    (ctx_core_req),
      .core_idle_i       (core_idle_o),
      .ctx_core_rd_en_o  (ctx_core_st_o.rd_en),
      .ctx_core_rd_idx_o (ctx_core_st_o.rd_idx),
      .ctx_core_rd_bb_o  (ctx_core_st_o.rd_bb),
      .ctx_core_rd_half_o(ctx_core_st_o.rd_half),
      .core_ctx_rd_data_i(core_ctx_rd_data_i),
      .ctx_core_chk_o    (ctx_core_st_o.chk),
      .ctx_core_wr_en_o  (ctx_core_st_o.wr_en),
      .ctx_core_wr_mid_o (ctx_core_st_o.wr_mid),
      .ctx_core_wr_idx_o (ctx_core_st_o.wr_idx),
      .ctx_core_wr_half_o(ctx_core_st_o.wr_half),
      .ctx_core_wr_data_o(ctx_core_st_o.wr_data),
      .pad_ctx_sess_i    (pad_ctx_sess_i),
      .ctx_pad_rs_valid_o(ctx_pad_rs_valid_o),
      .ctx_pad_rs_o      (ctx_pad_rs_o),
      .ctx_req_valid_o   (ctx_req_valid_o),
      .ctx_req_ready_i   (ctx_req_ready_i),
      .ctx_req_o         (ctx_req_o),
      .ctx_rsp_valid_i   (ctx_rsp_valid_i),
      .ctx_rsp_i         (ctx_rsp_i),
      .idle_o            (ctx_idle_o)
  );

endmodule
