// hce_cluster: one core cluster: sequencer, padding unit, controller (lane control, command
//            issue, save/restore: hce_cluster_lanes), key-store port, chain sequencers (one per
//            lane), tree sequencer, unified core, squeeze path (hce_cluster_sqz), output.
// Function : runs the jobs of one core on its two lanes (SHA-224/256 HASH, HMAC and CHAIN on
//            either lane, in lockstep; every other job on lane 0): HASH, HMAC, KMAC, CHAIN and
//            TREE, sessions included. Read commands out, read data in, key requests out and key
//            beats in, digests and XOF output out as DATA words (plus the tree sequencer's spill
//            bursts), then one STATUS word per job (hce_cluster_out). Each lane's padding
//            message comes from the sequencer or from the chain/tree sequencer of its job;
//            squeeze words of feedback DIGESTs go back to that sequencer. SAMPLE jobs send the
//            XOF words through the rejection sampler, which writes coefficients.
// Latency  : out_o is registered; see the units for their own latencies.
// Handshake: valid/ready on job, rd_cmd, rd (per lane), out, ctx_req, key_req and key_beat;
//            ctx_rsp and key_rsp have no ready (one response per READ / ACQUIRE, in request
//            order); abort_i and key_kill_i are sampled each cycle.
module hce_cluster
  import hce_pkg::*;
  import hce_cluster_pkg::*;
#(
    parameter int unsigned        CORE_ID       = 0,
    parameter int unsigned        AXI_DATA_W    = 128,
    parameter logic        [31:0] FEATURES      = HCE_FEATURES,  // FEAT_* bits: functions run
    parameter int unsigned        STACK_ENTRIES = 64,            // node-stack entries (TREE)
    parameter int unsigned        TREE_JOBS     = 1,             // tree contexts, 1 or 2

    parameter int unsigned SHA2_ROUNDS_PER_CYCLE = 1,  // SHA-2 rounds per round cycle, 1 or 2
    parameter bit          MASKED_KECCAK         = 0,  // masked Keccak option (units/masking)
    parameter bit          SILENT_INJ            = 0   // silent state-bank fault (option VERIFY)
) (
    input logic clk_i,  // eclk
    input logic rst_ni,  // eclk reset, low
    // Jobs from the dispatcher
    input logic job_valid_i,  // job offered
    output logic job_ready_o,  // job taken
    input hce_core_job_t job_i,  // job, lane in lane
    output logic [LANES-1:0] lane_busy_o,  // lane has a job
    output logic [LANES-1:0] lane_sha256_o,  // lane: SHA-224/256
    // Read commands
    output logic rd_cmd_valid_o,  // command offered
    input logic rd_cmd_ready_i,  // command taken
    output hce_rd_cmd_t rd_cmd_o,  // stream {core, lane}
    // Read data, one stream per lane
    input logic [LANES-1:0] rd_valid_i,  // beat offered
    output logic [LANES-1:0] rd_ready_o,  // beat taken
    input hce_rd_meta_t [LANES-1:0] rd_meta_i,  // beat side channel
    input logic [LANES-1:0][AXI_DATA_W-1:0] rd_data_i,  // bytes from byte 0
    // Output words
    output logic out_valid_o,  // word offered
    input logic out_ready_i,  // word taken
    output hce_out_word_t out_o,  // DATA or STATUS word
    input logic [LANES-1:0] out_hold_i,  // lane starts no burst
    // Abort
    input logic [LANES-1:0] abort_i,  // end the lane's job
    // State-bank parity
    output hce_ecc_evt_t par_evt_o,  // parity event
    input hce_ecc_inj_t par_inj_i,  // parity injection
    output logic par_inj_fired_o,  // injection applied
    // Midstate parity
    output hce_ecc_evt_t mid_evt_o,  // midstate event
    input hce_ecc_inj_t mid_inj_i,  // its injection
    input hce_ecc_inj_t sinj_i,  // silent state-bank fault (SILENT_INJ)
    output logic mid_inj_fired_o,  // injection applied
    // Context store
    output logic ctx_req_valid_o,  // request offered
    input logic ctx_req_ready_i,  // request taken
    output hce_ctx_req_t ctx_req_o,  // request
    input logic ctx_rsp_valid_i,  // READ response
    input hce_ctx_rsp_t ctx_rsp_i,  // ... payload
    // Key store
    output logic key_req_valid_o,  // request offered
    input logic key_req_ready_i,  // request taken
    output hce_key_req_t key_req_o,  // key request
    input logic key_rsp_valid_i,  // ACQUIRE answer
    input hce_key_rsp_t key_rsp_i,  // ... payload
    input logic key_beat_valid_i,  // key beat offered
    output logic key_beat_ready_o,  // key beat taken
    input hce_key_beat_t key_beat_i,  // key bytes (FETCH)
    input logic [WORD_W-1:0] key_beat_data1_i,  // their key share 1 (MASKED_KECCAK)
    input logic [LANES-1:0] key_kill_i,  // held slot zeroized
    // Tree sequencer configuration
    input logic [7:0] tree_limit_i,  // node-stack limit
    // Node stack RAS points
    input hce_ecc_inj_t stack_inj_i,  // injection
    output logic stack_inj_fired_o,  // ... applied
    output hce_ecc_evt_t stack_evt_o,  // ECC event
    input hce_scrub_ctrl_t stack_scrub_i,  // scrub control
    output logic stack_scrub_valid_o,  // scrub: uncorrected
    output logic [15:0] stack_scrub_addr_o,  // ... word address
    // Idle clock gating (EREG_CG_CTRL, EREG_CG_GATED)
    input logic cg_disable_i,  // clock always on
    output logic cg_gated_o,  // edge gated
    // Masked Keccak (MASKED_KECCAK; unused inputs and zero outputs otherwise)
    input logic seed_valid_i,  // seed word offered
    output logic seed_ready_o,  // seed word taken
    input logic [63:0] seed_i,  // PRNG seed word
    output logic seed_req_o,  // PRNG wants seed
    output logic seed_rep_o,  // repeated word
    input logic [15:0] reseed_perms_i,  // perms per seed
    input logic [31:0] ent_timeout_i,  // 0: no time-out
    output logic rnd_wait_o,  // waits for PRNG
    output logic ent_tmo_o  // time-out (pulse)
);

  if (CORE_ID >= MAX_CORES) begin : gen_err_core_id
    $error("hce_cluster: CORE_ID must be below MAX_CORES");
  end
  if ((AXI_DATA_W != 64) && (AXI_DATA_W != 128)) begin : gen_err_axi_data_w
    $error("hce_cluster: AXI_DATA_W must be 64 or 128");
  end

  // Controller <-> sequencer
  logic             [    LANES-1:0]             ctrl_seq_start;
  hce_seq_job_t                                 ctrl_seq_job;
  logic             [    LANES-1:0]             ctrl_seq_kill;
  logic             [    LANES-1:0]             seq_ctrl_idle;
  logic             [    LANES-1:0]             seq_ctrl_poison;
  logic             [    LANES-1:0]             seq_ctrl_bus_err;
  // Sequencer -> padding
  logic             [    LANES-1:0]             seq_pad_valid;
  logic             [    LANES-1:0]             seq_pad_ready;
  hce_byte_word_t   [    LANES-1:0]             seq_pad_word;
  // Sequencer <-> chain and tree sequencers
  logic             [    LANES-1:0]             seq_cts_valid;
  logic             [    LANES-1:0]             seq_cts_ready;
  hce_byte_word_t   [    LANES-1:0]             seq_cts_word;
  logic             [    LANES-1:0]             cts_seq_cmd_valid;
  logic             [    LANES-1:0]             cts_seq_cmd_ready;
  hce_cts_rd_t      [    LANES-1:0]             cts_seq_cmd;
  // Controller <-> padding
  logic             [    LANES-1:0]             ctrl_pad_start;
  hce_pad_job_t                                 ctrl_pad_job;
  logic             [    LANES-1:0]             ctrl_pad_flush;
  logic             [    LANES-1:0]             ctrl_pad_taken;
  logic             [    LANES-1:0]             ctrl_pad_hold;
  logic             [    LANES-1:0]             pad_ctrl_blk_ready;
  logic             [    LANES-1:0]             pad_ctrl_blk_final;
  logic             [    LANES-1:0]             pad_ctrl_idle;
  hce_pad_sess_t    [    LANES-1:0]             pad_ctx_sess;
  // Save/restore engine <-> padding and core, lane state
  logic                                         ctx_pad_rs_valid;
  hce_pad_rs_t                                  ctx_pad_rs;
  logic                                         core_idle;
  hce_cl_st_port_t                              ctx_core_st;
  logic             [    LANES-1:0]             lane_kill;
  logic             [    LANES-1:0]             lane_sqz_idle;
  // Key-store port <-> lane control, key words to the padding unit
  hce_cl_key_req_t                              ctrl_key;
  hce_cl_key_ans_t                              key_ctrl;
  logic                                         key_pad_valid;
  logic                                         key_pad_ready;
  logic             [    LANES-1:0]             pad_key_due;
  hce_key_word_t                                key_pad_word;
  logic             [   WORD_W-1:0]             key_pad_data1;
  logic             [   WORD_W-1:0]             pad_core_bb_wr_data1;
  // Padding unit message input: the sequencer's or the chain and tree sequencer's words
  logic             [    LANES-1:0]             ctrl_pad_src_cts;
  logic             [    LANES-1:0]             msg_pad_valid;
  logic             [    LANES-1:0]             pad_msg_ready;
  hce_byte_word_t   [    LANES-1:0]             msg_pad_word;
  // Controller <-> chain and tree sequencer (of the lane's job)
  logic             [    LANES-1:0]             ctrl_cts_start;
  hce_cts_job_t                                 ctrl_cts_job;
  logic             [    LANES-1:0]             ctrl_cts_kill;
  logic             [    LANES-1:0]             ctrl_cts_tree;
  logic             [    LANES-1:0]             cts_ctrl_pass_valid;
  logic             [    LANES-1:0]             ctrl_cts_pass_ready;
  hce_cts_pass_t    [    LANES-1:0]             cts_ctrl_pass;
  logic             [    LANES-1:0]             cts_ctrl_done;
  logic             [    LANES-1:0]             cts_ctrl_idle;
  logic             [    LANES-1:0]             cts_ctrl_join;
  hce_cl_cts_err_t                              msk_ctrl_err;  // errors from u_msk
  logic             [    LANES-1:0]             cts_ctrl_err;
  hce_status_e      [    LANES-1:0]             cts_ctrl_err_status;
  logic             [    LANES-1:0][      15:0] cts_ctrl_err_detail;
  logic             [    LANES-1:0]             cts_pad_valid;
  logic             [    LANES-1:0]             cts_pad_ready;
  hce_byte_word_t   [    LANES-1:0]             cts_pad_word;
  hce_bb_patch_t    [    LANES-1:0]             cts_core_patch;
  logic             [    LANES-1:0]             fb_cts_valid;
  logic             [    LANES-1:0]             cts_fb_ready;
  logic                                         cts_out_valid;
  logic                                         cts_out_ready;
  hce_out_word_t                                cts_out_word;
  // Padding -> core
  logic                                         pad_core_bb_wr_valid;
  hce_bb_wr_t                                   pad_core_bb_wr;
  // Controller <-> core
  logic                                         ctrl_core_cmd_valid;
  logic                                         core_ctrl_cmd_ready;
  hce_core_cmd_t                                ctrl_core_cmd;
  logic                                         core_ctrl_bb_taken;
  logic                                         core_ctrl_busy;
  logic             [    LANES-1:0]             ctrl_core_abort;
  hce_cl_core_rpt_t                             core_ctrl_rpt;
  // Core <-> squeeze
  logic                                         core_sqz_dig_valid;
  logic                                         sqz_core_dig_ready;
  logic             [BLK_WORDS-1:0][WORD_W-1:0] core_sqz_dig_words;
  logic             [BLK_WORDS-1:0][WORD_W-1:0] core_sqz_dig_shr1;
  logic                                         core_msk_unused;  // share-bank injection
  // Save / restore port
  logic             [   WORD_W-1:0]             core_st_rd_data;
  // Controller <-> squeeze
  logic                                         ctrl_sqz_cmd_valid;
  logic                                         sqz_ctrl_cmd_ready;
  hce_sqz_cmd_t                                 ctrl_sqz_cmd;
  logic                                         sqz_ctrl_done;
  logic                                         ctrl_out_sqz_drop;
  // Squeeze or sampler -> output mux, sampler <-> lane control
  logic                                         sqz_out_valid;
  logic                                         sqz_out_ready;
  hce_out_word_t                                sqz_out_word;
  logic                                         sqz_out_fb;
  logic             [LANE_ID_W-1:0]             sqz_out_lane;
  logic             [    LANES-1:0]             smp_ctrl_full;
  logic             [    LANES-1:0]             ctrl_sqz_idle;
  // Controller -> output mux, one STATUS register per lane
  logic             [    LANES-1:0]             ctrl_out_status_valid;
  logic             [    LANES-1:0]             out_ctrl_status_ready;
  hce_out_word_t    [    LANES-1:0]             ctrl_out_status;
  // Idle clock gate: the units' idle reports, the input events that wake the cluster
  logic                                         clk_cl;  // gated cluster clock
  logic                                         ctx_cg_idle;
  logic                                         cg_mid_held;  // kept midstate not yet zeroed
  logic                                         cts_cg_init_done;
  logic                                         cg_idle;
  logic                                         cg_wake;
  logic                                         cg_hold;
  logic                                         cg_pulse;
  // Masked Keccak
  logic                                         msk_core_masked;
  logic                                         core_msk_wait;

  // -----------------------------------------------------------------------------------------
  // Idle clock gate (free-running clk_i). Idle: no job on either lane, every unit drained (no
  // read, key or context request outstanding, no save or restore, nothing in the squeeze,
  // STATUS, output or tree paths, no event or fired pulse on an output), the node stack
  // swept after reset and no kept CHAIN midstate waiting for its release clear (its idle
  // count runs on the cluster clock). Wake: any input event the units would see at the coming
  // edge (job offer, abort, key kill, read beat, context or key
  // response, key beat); the clock also runs while node-stack scrubbing is enabled (the
  // scrubber's interval timer runs on the cluster clock) and while an injection is armed,
  // and one cycle after its arm falls (the units see the arm drop before gating).
  // -----------------------------------------------------------------------------------------
  assign cg_idle = (lane_busy_o == '0) && (&seq_ctrl_idle) && (&pad_ctrl_idle) &&
      (&cts_ctrl_idle) && (&key_ctrl.idle) && (&ctrl_sqz_idle) && core_idle &&
      !core_ctrl_busy && ctx_cg_idle && (ctrl_out_status_valid == '0) && !sqz_out_valid &&
      !cts_out_valid && !out_valid_o && !rd_cmd_valid_o && !key_req_valid_o &&
      !ctx_req_valid_o && cts_cg_init_done && !cg_mid_held && !cg_pulse;
  // A registered pulse output must fall at the next edge: no gating while one is high.
  assign cg_pulse = par_evt_o.corr || par_evt_o.uncorr || mid_evt_o.corr || mid_evt_o.uncorr ||
      stack_evt_o.corr || stack_evt_o.uncorr || par_inj_fired_o || mid_inj_fired_o ||
      stack_inj_fired_o || stack_scrub_valid_o;
  assign cg_wake = job_valid_i || (|abort_i) || (|key_kill_i) || (|rd_valid_i) ||
      ctx_rsp_valid_i || key_rsp_valid_i || key_beat_valid_i || stack_scrub_i.enable ||
      seed_valid_i;
  assign cg_hold = par_inj_i.arm || mid_inj_i.arm || stack_inj_i.arm || sinj_i.arm;

  hce_cluster_cg u_cg (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .disable_i(cg_disable_i),
      .test_en_i(1'b0),
      .idle_i   (cg_idle),
      .wake_i   (cg_wake),
      .hold_i   (cg_hold),
      .clk_o    (clk_cl),
      .gated_o  (cg_gated_o)
  );


  hce_seq #(
      .CORE_ID   (CORE_ID),
      .AXI_DATA_W(AXI_DATA_W)
  ) u_seq (
      .clk_i              (clk_cl),
      .rst_ni             (rst_ni),
      .ctrl_seq_start_i   (ctrl_seq_start),
      .ctrl_seq_job_i     (ctrl_seq_job),
      .ctrl_seq_kill_i    (ctrl_seq_kill),
      .seq_ctrl_idle_o    (seq_ctrl_idle),
      .seq_ctrl_poison_o  (seq_ctrl_poison),
      .seq_ctrl_bus_err_o (seq_ctrl_bus_err),
      .rd_cmd_valid_o     (rd_cmd_valid_o),
      .rd_cmd_ready_i     (rd_cmd_ready_i),
      .rd_cmd_o           (rd_cmd_o),
      .rd_valid_i         (rd_valid_i),
      .rd_ready_o         (rd_ready_o),
      .rd_meta_i          (rd_meta_i),
      .rd_data_i          (rd_data_i),
      .seq_pad_valid_o    (seq_pad_valid),
      .seq_pad_ready_i    (seq_pad_ready),
      .seq_pad_word_o     (seq_pad_word),
      .seq_cts_valid_o    (seq_cts_valid),
      .seq_cts_ready_i    (seq_cts_ready),
      .seq_cts_word_o     (seq_cts_word),
      .cts_seq_cmd_valid_i(cts_seq_cmd_valid),
      .cts_seq_cmd_ready_o(cts_seq_cmd_ready),
      .cts_seq_cmd_i      (cts_seq_cmd)
  );

  // -----------------------------------------------------------------------------------------
  // Key-store port: requests of both lanes, answers, key words to the padding unit
  // -----------------------------------------------------------------------------------------
  hce_cluster_key #(
      .MASKED_KECCAK(MASKED_KECCAK)
  ) u_key (
      .clk_i           (clk_cl),
      .rst_ni          (rst_ni),
      .lane_acquire_i  (ctrl_key.acquire),
      .lane_slot_i     (ctrl_key.slot),
      .lane_jop_i      (ctrl_key.jop),
      .lane_alg_i      (ctrl_key.alg),
      .lane_masked_i   (job_i.masked),
      .lane_fetch_i    (ctrl_key.fetch),
      .lane_key_due_i  (pad_key_due),
      .lane_end_i      (ctrl_key.free),
      .lane_kill_i     (lane_kill),
      .key_rsp_valid_o (key_ctrl.rsp_valid),
      .key_rsp_status_o(key_ctrl.rsp_status),
      .key_rsp_len_o   (key_ctrl.rsp_len),
      .key_rsp_gen_o   (key_ctrl.rsp_gen),
      .key_zeroized_o  (key_ctrl.zeroized),
      .key_ecc_o       (key_ctrl.ecc),
      .key_idle_o      (key_ctrl.idle),
      .key_req_valid_o (key_req_valid_o),
      .key_req_ready_i (key_req_ready_i),
      .key_req_o       (key_req_o),
      .key_rsp_valid_i (key_rsp_valid_i),
      .key_rsp_i       (key_rsp_i),
      .key_beat_valid_i(key_beat_valid_i),
      .key_beat_ready_o(key_beat_ready_o),
      .key_beat_i      (key_beat_i),
      .key_beat_data1_i(key_beat_data1_i),
      .key_kill_i      (key_kill_i),
      .key_pad_valid_o (key_pad_valid),
      .key_pad_ready_i (key_pad_ready),
      .key_pad_word_o  (key_pad_word),
      .key_pad_data1_o (key_pad_data1)
  );

  // -----------------------------------------------------------------------------------------
  // Chain and tree sequencers and their lane channels
  // -----------------------------------------------------------------------------------------
  hce_cluster_cts #(
      .CORE_ID      (CORE_ID),
      .STACK_ENTRIES(STACK_ENTRIES),
      .TREE_JOBS    (TREE_JOBS)
  ) u_cts (
      .clk_i                (clk_cl),
      .rst_ni               (rst_ni),
      .ctrl_cts_start_i     (ctrl_cts_start),
      .ctrl_cts_job_i       (ctrl_cts_job),
      .ctrl_cts_kill_i      (ctrl_cts_kill),
      .ctrl_cts_tree_i      (ctrl_cts_tree),
      .cts_ctrl_pass_valid_o(cts_ctrl_pass_valid),
      .ctrl_cts_pass_ready_i(ctrl_cts_pass_ready),
      .cts_ctrl_pass_o      (cts_ctrl_pass),
      .cts_ctrl_join_o      (cts_ctrl_join),
      .cts_ctrl_done_o      (cts_ctrl_done),
      .cts_ctrl_err_o       (cts_ctrl_err),
      .cts_ctrl_err_status_o(cts_ctrl_err_status),
      .cts_ctrl_err_detail_o(cts_ctrl_err_detail),
      .cts_ctrl_idle_o      (cts_ctrl_idle),
      .seq_cts_valid_i      (seq_cts_valid),
      .seq_cts_ready_o      (seq_cts_ready),
      .seq_cts_word_i       (seq_cts_word),
      .cts_seq_cmd_valid_o  (cts_seq_cmd_valid),
      .cts_seq_cmd_ready_i  (cts_seq_cmd_ready),
      .cts_seq_cmd_o        (cts_seq_cmd),
      .cts_pad_valid_o      (cts_pad_valid),
      .cts_pad_ready_i      (cts_pad_ready),
      .cts_pad_word_o       (cts_pad_word),
      .fb_cts_valid_i       (fb_cts_valid),
      .cts_fb_ready_o       (cts_fb_ready),
      .fb_word_i            (sqz_out_word),
      .cts_out_valid_o      (cts_out_valid),
      .cts_out_ready_i      (cts_out_ready),
      .cts_out_o            (cts_out_word),
      .cts_core_patch_o     (cts_core_patch),
      .tree_limit_i         (tree_limit_i),
      .stack_inj_i          (stack_inj_i),
      .stack_inj_fired_o    (stack_inj_fired_o),
      .stack_evt_o          (stack_evt_o),
      .stack_scrub_i        (stack_scrub_i),
      .stack_scrub_valid_o  (stack_scrub_valid_o),
      .stack_scrub_addr_o   (stack_scrub_addr_o),
      .stack_init_done_o    (cts_cg_init_done)
  );

  // The padding unit's message input of each lane: the sequencer's words, or the chain and
  // tree sequencer's (CHAIN/TREE passes, HMAC outer pass), as the lane control selects.
  for (genvar l = 0; l < LANES; l++) begin : gen_msg
    assign msg_pad_valid[l] = ctrl_pad_src_cts[l] ? cts_pad_valid[l] : seq_pad_valid[l];
    assign msg_pad_word[l]  = ctrl_pad_src_cts[l] ? cts_pad_word[l] : seq_pad_word[l];
    assign seq_pad_ready[l] = !ctrl_pad_src_cts[l] && pad_msg_ready[l];
    assign cts_pad_ready[l] = ctrl_pad_src_cts[l] && pad_msg_ready[l];
  end

  hce_pad #(
      .MASKED_KECCAK(MASKED_KECCAK)
  ) u_pad (
      .clk_i                 (clk_cl),
      .rst_ni                (rst_ni),
      .ctrl_pad_start_i      (ctrl_pad_start),
      .ctrl_pad_job_i        (ctrl_pad_job),
      .ctrl_pad_flush_i      (ctrl_pad_flush),
      .ctrl_pad_taken_i      (ctrl_pad_taken),
      .ctrl_pad_hold_i       (ctrl_pad_hold),
      .pad_ctrl_blk_ready_o  (pad_ctrl_blk_ready),
      .pad_ctrl_blk_final_o  (pad_ctrl_blk_final),
      .seq_pad_valid_i       (msg_pad_valid),
      .seq_pad_ready_o       (pad_msg_ready),
      .seq_pad_word_i        (msg_pad_word),
      .ctx_pad_rs_valid_i    (ctx_pad_rs_valid),
      .ctx_pad_rs_i          (ctx_pad_rs),
      .pad_ctrl_idle_o       (pad_ctrl_idle),
      .pad_ctx_sess_o        (pad_ctx_sess),
      .key_pad_valid_i       (key_pad_valid),
      .key_pad_ready_o       (key_pad_ready),
      .pad_key_due_o         (pad_key_due),
      .key_pad_word_i        (key_pad_word),
      .key_pad_data1_i       (key_pad_data1),
      .pad_core_bb_wr_valid_o(pad_core_bb_wr_valid),
      .pad_core_bb_wr_o      (pad_core_bb_wr),
      .pad_core_bb_wr_data1_o(pad_core_bb_wr_data1)
  );

  // -----------------------------------------------------------------------------------------
  // Cluster controller: lane control, command issue, save/restore engine
  // -----------------------------------------------------------------------------------------
  hce_cluster_lanes #(
      .FEATURES (FEATURES),
      .TREE_JOBS(TREE_JOBS)
  ) u_lanes (
      .clk_i                  (clk_cl),
      .rst_ni                 (rst_ni),
      .job_valid_i            (job_valid_i),
      .job_ready_o            (job_ready_o),
      .job_i                  (job_i),
      .lane_busy_o            (lane_busy_o),
      .lane_sha256_o          (lane_sha256_o),
      .abort_i                (abort_i),
      .ctrl_seq_start_o       (ctrl_seq_start),
      .ctrl_seq_job_o         (ctrl_seq_job),
      .ctrl_seq_kill_o        (ctrl_seq_kill),
      .seq_ctrl_idle_i        (seq_ctrl_idle),
      .seq_ctrl_poison_i      (seq_ctrl_poison),
      .seq_ctrl_bus_err_i     (seq_ctrl_bus_err),
      .ctrl_pad_start_o       (ctrl_pad_start),
      .ctrl_pad_job_o         (ctrl_pad_job),
      .ctrl_pad_flush_o       (ctrl_pad_flush),
      .ctrl_pad_src_cts_o     (ctrl_pad_src_cts),
      .ctrl_pad_taken_o       (ctrl_pad_taken),
      .ctrl_pad_hold_o        (ctrl_pad_hold),
      .pad_ctrl_blk_ready_i   (pad_ctrl_blk_ready),
      .pad_ctrl_blk_final_i   (pad_ctrl_blk_final),
      .pad_ctrl_idle_i        (pad_ctrl_idle),
      .pad_ctx_sess_i         (pad_ctx_sess),
      .ctx_pad_rs_valid_o     (ctx_pad_rs_valid),
      .ctx_pad_rs_o           (ctx_pad_rs),
      .ctrl_cts_start_o       (ctrl_cts_start),
      .ctrl_cts_job_o         (ctrl_cts_job),
      .ctrl_cts_kill_o        (ctrl_cts_kill),
      .ctrl_cts_tree_o        (ctrl_cts_tree),
      .cts_ctrl_pass_valid_i  (cts_ctrl_pass_valid),
      .ctrl_cts_pass_ready_o  (ctrl_cts_pass_ready),
      .cts_ctrl_pass_i        (cts_ctrl_pass),
      .cts_ctrl_done_i        (cts_ctrl_done),
      .cts_ctrl_idle_i        (cts_ctrl_idle),
      .cts_ctrl_join_i        (cts_ctrl_join),
      .cts_ctrl_err_i         (msk_ctrl_err),
      .ctrl_key_o             (ctrl_key),
      .key_ctrl_i             (key_ctrl),
      .ctrl_core_cmd_valid_o  (ctrl_core_cmd_valid),
      .core_ctrl_cmd_ready_i  (core_ctrl_cmd_ready),
      .ctrl_core_cmd_o        (ctrl_core_cmd),
      .core_ctrl_bb_taken_i   (core_ctrl_bb_taken),
      .core_ctrl_busy_i       (core_ctrl_busy),
      .ctrl_core_abort_o      (ctrl_core_abort),
      .core_ctrl_rpt_i        (core_ctrl_rpt),
      .ctx_core_st_o          (ctx_core_st),
      .core_ctx_rd_data_i     (core_st_rd_data),
      .core_idle_o            (core_idle),
      .ctrl_sqz_cmd_valid_o   (ctrl_sqz_cmd_valid),
      .sqz_ctrl_cmd_ready_i   (sqz_ctrl_cmd_ready),
      .ctrl_sqz_cmd_o         (ctrl_sqz_cmd),
      .sqz_ctrl_done_i        (sqz_ctrl_done),
      .ctrl_out_sqz_drop_o    (ctrl_out_sqz_drop),
      .lane_sqz_idle_o        (lane_sqz_idle),
      .ctrl_sqz_idle_i        (ctrl_sqz_idle),
      .smp_ctrl_full_i        (smp_ctrl_full),
      .lane_kill_o            (lane_kill),
      .ctx_req_valid_o        (ctx_req_valid_o),
      .ctx_req_ready_i        (ctx_req_ready_i),
      .ctx_req_o              (ctx_req_o),
      .ctx_rsp_valid_i        (ctx_rsp_valid_i),
      .ctx_rsp_i              (ctx_rsp_i),
      .ctx_idle_o             (ctx_cg_idle),
      .par_evt_o              (par_evt_o),
      .mid_evt_o              (mid_evt_o),
      .ctrl_out_status_valid_o(ctrl_out_status_valid),
      .out_ctrl_status_ready_i(out_ctrl_status_ready),
      .ctrl_out_status_o      (ctrl_out_status),
      .mid_held_o             (cg_mid_held)
  );

  // -----------------------------------------------------------------------------------------
  // Masked Keccak: lane 0's masked flag to the core command, the entropy time-out as a lane 0
  // error beside the chain and tree sequencers' errors.
  // -----------------------------------------------------------------------------------------
  hce_cluster_msk #(
      .MASKED_KECCAK(MASKED_KECCAK)
  ) u_msk (
      .clk_i           (clk_cl),
      .rst_ni          (rst_ni),
      .job_accept_i    (job_valid_i && job_ready_o),
      .job_lane_i      (job_i.lane),
      .job_masked_i    (job_i.masked),
      .cmd_masked_o    (msk_core_masked),
      .rnd_wait_i      (core_msk_wait),
      .ent_timeout_i   (ent_timeout_i),
      .tmo_o           (ent_tmo_o),
      .cts_err_i       (cts_ctrl_err),
      .cts_err_status_i(cts_ctrl_err_status),
      .cts_err_detail_i(cts_ctrl_err_detail),
      .err_o           (msk_ctrl_err.err),
      .err_status_o    (msk_ctrl_err.err_status),
      .err_detail_o    (msk_ctrl_err.err_detail)
  );

  assign rnd_wait_o = core_msk_wait;

  hce_core #(
      .SHA2_ROUNDS_PER_CYCLE(SHA2_ROUNDS_PER_CYCLE),
      .MASKED_KECCAK        (MASKED_KECCAK),
      .SILENT_INJ           (SILENT_INJ)
  ) u_core (
      .clk_i            (clk_cl),
      .rst_ni           (rst_ni),
      .cmd_valid_i      (ctrl_core_cmd_valid),
      .cmd_ready_o      (core_ctrl_cmd_ready),
      .cmd_i            (ctrl_core_cmd),
      .bb_wr_valid_i    (pad_core_bb_wr_valid),
      .bb_wr_i          (pad_core_bb_wr),
      .bb_taken_o       (core_ctrl_bb_taken),
      .bb_patch_i       (cts_core_patch),
      .dig_valid_o      (core_sqz_dig_valid),
      .dig_ready_i      (sqz_core_dig_ready),
      .dig_words_o      (core_sqz_dig_words),
      .st_rd_en_i       (ctx_core_st.rd_en),
      .st_rd_idx_i      (ctx_core_st.rd_idx),
      .st_rd_bb_i       (ctx_core_st.rd_bb),
      .st_rd_half_i     (ctx_core_st.rd_half),
      .st_rd_data_o     (core_st_rd_data),
      .st_chk_i         (ctx_core_st.chk),
      .st_wr_en_i       (ctx_core_st.wr_en),
      .st_wr_mid_i      (ctx_core_st.wr_mid),
      .st_wr_idx_i      (ctx_core_st.wr_idx),
      .st_wr_half_mask_i(ctx_core_st.wr_half),
      .st_wr_data_i     (ctx_core_st.wr_data),
      .busy_o           (core_ctrl_busy),
      .abort_i          (ctrl_core_abort),
      .par_err_o        (core_ctrl_rpt.par_err),
      .par_grp_o        (core_ctrl_rpt.par_grp),
      .par_lane_o       (core_ctrl_rpt.par_lane),
      .par_multi_o      (core_ctrl_rpt.par_multi),
      .par_inj_i        (par_inj_i),
      .par_inj_fired_o  (par_inj_fired_o),
      .mid_bad_o        (core_ctrl_rpt.mid_bad),
      .mid_multi_o      (core_ctrl_rpt.mid_multi),
      .mid_grp_o        (core_ctrl_rpt.mid_grp),
      .mid_word_o       (core_ctrl_rpt.mid_word),
      .mid_inj_i        (mid_inj_i),
      .mid_inj_fired_o  (mid_inj_fired_o),
      .sinj_i           (sinj_i),
      // Masked Keccak. Block-buffer share 1 is the padding unit's share-1 word: a masked
      // KMAC job's key share 1, zero for every public byte.
      .cmd_masked_i     (msk_core_masked),
      .bb_wr_data1_i    (pad_core_bb_wr_data1),
      .seed_valid_i     (seed_valid_i),
      .seed_ready_o     (seed_ready_o),
      .seed_i           (seed_i),
      .seed_req_o       (seed_req_o),
      .seed_rep_o       (seed_rep_o),
      .reseed_perms_i   (reseed_perms_i),
      .rnd_wait_o       (core_msk_wait),
      .shr_inj_i        ('0),
      .shr_inj_fired_o  (core_msk_unused),
      .dig_shr1_o       (core_sqz_dig_shr1)
  );

  // -----------------------------------------------------------------------------------------
  // Squeeze unit and rejection sampler (SAMPLE jobs): the sampler's coefficient words take the
  // squeeze words' place at the output mux from the job's acceptance to its STATUS word.
  // -----------------------------------------------------------------------------------------
  logic unused_core_msk;
  assign unused_core_msk = core_msk_unused;

  hce_cluster_sqz #(
      .MASKED_KECCAK(MASKED_KECCAK)
  ) u_sqz (
      .clk_i               (clk_cl),
      .rst_ni              (rst_ni),
      .ctrl_sqz_cmd_valid_i(ctrl_sqz_cmd_valid),
      .sqz_ctrl_cmd_ready_o(sqz_ctrl_cmd_ready),
      .ctrl_sqz_cmd_i      (ctrl_sqz_cmd),
      .sqz_ctrl_done_o     (sqz_ctrl_done),
      .core_sqz_dig_valid_i(core_sqz_dig_valid),
      .sqz_core_dig_ready_o(sqz_core_dig_ready),
      .core_sqz_dig_words_i(core_sqz_dig_words),
      .core_sqz_dig_shr1_i (core_sqz_dig_shr1),
      .job_valid_i         (job_valid_i),
      .job_ready_i         (job_ready_o),
      .job_op_i            (job_i.op),
      .job_id_i            (job_i.job_id),
      .job_params_i        (hce_sample_params_t'(job_i.params)),
      .smp_status_valid_i  (ctrl_out_status_valid[0]),
      .smp_status_ready_i  (out_ctrl_status_ready[0]),
      .smp_kill_i          (lane_kill[0]),
      .sqz_out_valid_o     (sqz_out_valid),
      .sqz_out_ready_i     (sqz_out_ready),
      .sqz_out_word_o      (sqz_out_word),
      .sqz_out_fb_o        (sqz_out_fb),
      .sqz_out_lane_o      (sqz_out_lane),
      .lane_sqz_idle_i     (lane_sqz_idle),
      .smp_ctrl_full_o     (smp_ctrl_full),
      .ctrl_sqz_idle_o     (ctrl_sqz_idle)
  );

  // -----------------------------------------------------------------------------------------
  // Output mux and register
  // -----------------------------------------------------------------------------------------
  hce_cluster_out u_out (
      .clk_i                (clk_cl),
      .rst_ni               (rst_ni),
      .sqz_out_valid        (sqz_out_valid),
      .sqz_out_ready        (sqz_out_ready),
      .sqz_out_word         (sqz_out_word),
      .sqz_out_fb           (sqz_out_fb),
      .sqz_out_lane         (sqz_out_lane),
      .ctrl_out_sqz_drop    (ctrl_out_sqz_drop),
      .fb_cts_valid         (fb_cts_valid),
      .cts_fb_ready         (cts_fb_ready),
      .cts_out_valid        (cts_out_valid),
      .cts_out_ready        (cts_out_ready),
      .cts_out_word         (cts_out_word),
      .ctrl_out_status_valid(ctrl_out_status_valid),
      .out_ctrl_status_ready(out_ctrl_status_ready),
      .ctrl_out_status      (ctrl_out_status),
      .out_hold_i           (out_hold_i),
      .out_valid_o          (out_valid_o),
      .out_ready_i          (out_ready_i),
      .out_o                (out_o)
  );

endmodule
