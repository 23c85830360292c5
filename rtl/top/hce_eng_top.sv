// hce_eng_top: the engine clock domain of Abacus-HCE (eclk).
// Function : the dispatcher with its job window, one core cluster per core, the read-command
//            arbiter, the output arbiter, the context store, the key store, the engine
//            registers and the RAS event collector, between the engine sides of the crossings
//            in hce_cdc. Read stream s = 2*core +
//            lane feeds lane `lane` of cluster `core`.
// Latency  : see the units; a job leaving the job FIFO is offered to a cluster in the next
//            cycle on an idle engine (dispatcher bypass), else two cycles or more later.
// Handshake: valid/ready on every port.
module hce_eng_top
  import hce_pkg::*;
  import hce_disp_pkg::*;
#(
    parameter  int unsigned NUM_CORES       = 4,
    parameter  int unsigned NUM_QUEUES      = 8,
    parameter  int unsigned AXI_DATA_W      = 128,
    parameter  int unsigned DISPATCH_WINDOW = 16,
    parameter  int unsigned NUM_CONTEXTS    = 64,
    parameter  int unsigned NUM_KEYS        = 16,
    localparam int unsigned NumStreams      = 2 * NUM_CORES,

    parameter int unsigned SHA2_ROUNDS_PER_CYCLE = 1,  // SHA-2 rounds per round cycle, 1 or 2
    parameter bit          VERIFY                = 0,  // compare channels of verified jobs
    parameter bit          MASKED_KECCAK         = 0,  // masked Keccak option (units/masking)
    parameter int unsigned TREE_JOBS             = 1   // TREE jobs per core, 1 or 2
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // Engine commands from the job FIFO
    input  logic                                           cmd_valid_i,
    output logic                                           cmd_ready_o,
    input  hce_eng_cmd_t                                   cmd_i,
    // Read commands to the read-command FIFO
    output logic                                           rd_cmd_valid_o,
    input  logic                                           rd_cmd_ready_i,
    output hce_rd_cmd_t                                    rd_cmd_o,
    // Read data from the read-data FIFOs, one per stream
    input  logic          [NumStreams-1:0]                 rd_valid_i,
    output logic          [NumStreams-1:0]                 rd_ready_o,
    input  hce_rd_meta_t  [NumStreams-1:0]                 rd_meta_i,
    input  logic          [NumStreams-1:0][AXI_DATA_W-1:0] rd_data_i,
    // Output words to the output FIFO
    output logic                                           out_valid_o,
    input  logic                                           out_ready_i,
    output hce_out_word_t                                  out_o,
    // Rewind-done toggles of the write DMA, per job id (synchronized to eclk)
    input  logic          [MAX_WINDOW-1:0]                 rew_done_tgl_i,
    // Spill credits returned by the write DMA (Gray count per core, synchronized to eclk)
    input  hce_spill_cr_t [ NUM_CORES-1:0]                 spill_ret_i,
    // CSR requests and responses through the CSR crossing
    input  logic                                           csr_req_valid_i,
    output logic                                           csr_req_ready_o,
    input  hce_csr_req_t                                   csr_req_i,
    output logic                                           csr_rsp_valid_o,
    input  logic                                           csr_rsp_ready_i,
    output hce_csr_rsp_t                                   csr_rsp_o,
    // Key loads and zeroizes from the key-load FIFO
    input  logic                                           key_valid_i,
    output logic                                           key_ready_o,
    input  hce_key_load_t                                  key_i,
    input  logic          [     KEY_W-1:0]                 key1_i,           // its key share 1
    // RAS events to the RAS event FIFO
    output logic                                           ras_valid_o,
    input  logic                                           ras_ready_i,
    output hce_ras_evt_t                                   ras_o,
    // Injection allowed (life-cycle enable and not INJ_LOCK, synchronized in hce_cdc)
    input  logic                                           inj_allow_i,
    // Entropy words from the entropy crossing; ERR_CAUSE_ENTROPY event pulses (MASKED_KECCAK)
    input  logic                                           ent_valid_i,
    output logic                                           ent_ready_o,
    input  logic          [          63:0]                 ent_data_i,
    output logic                                           ent_evt_o
);

  localparam int unsigned WinCntW = $clog2(DISPATCH_WINDOW + 1);

  // ---------------------------------------------------------------------------------------------
  // Dispatcher
  // ---------------------------------------------------------------------------------------------
  logic           [      NUM_CORES-1:0]            disp_cl_job_valid;
  logic           [      NUM_CORES-1:0]            cl_disp_job_ready;
  hce_core_job_t                                   disp_cl_job;
  logic           [      NUM_CORES-1:0][LANES-1:0] cl_disp_lane_busy;
  logic           [      NUM_CORES-1:0][LANES-1:0] cl_regs_lane_sha256;
  logic           [      NUM_CORES-1:0][LANES-1:0] disp_cl_abort;
  logic                                            disp_arb_sts_valid;
  logic                                            arb_disp_sts_ready;
  hce_out_word_t                                   disp_arb_sts;
  logic                                            arb_disp_done_valid;
  hce_done_t                                       arb_disp_done;
  logic                                            disp_ras_retry_evt_valid;
  hce_ras_evt_t                                    disp_ras_retry_evt;
  logic                                            disp_regs_idle;
  logic                                            disp_regs_issue_pending;
  logic           [        WinCntW-1:0]            disp_regs_win_count;
  logic           [DISPATCH_WINDOW-1:0]            disp_regs_win_valid;
  logic           [DISPATCH_WINDOW-1:0]            disp_regs_win_running;
  logic           [      NUM_CORES-1:0][LANES-1:0] disp_regs_lane_assigned;
  logic                                            disp_regs_job_taken;
  logic                                            disp_regs_job_aborted;
  logic                                            disp_regs_bad_job_id;
  // Compare channels of the output arbiter (VERIFY; tied off inside the units otherwise)
  logic                                            disp_arb_vfy_alloc_valid;
  hce_vfy_alloc_t                                  disp_arb_vfy_alloc;
  logic           [      NUM_CORES-1:0]            arb_disp_vfy_busy;
  logic           [      NUM_CORES-1:0][LANES-1:0] arb_cl_vfy_hold;
  logic           [      NUM_CORES-1:0][LANES-1:0] arb_disp_vfy_kill;

  logic                                            ctx_disp_inval_valid;
  logic           [     CTX_SLOT_W-1:0]            ctx_disp_inval_slot;
  // Context-store slot valid bits: to the dispatcher (residency) and the engine registers
  logic           [   NUM_CONTEXTS-1:0]            ctx_regs_slot_valid;
  hce_dispatcher #(
      .NUM_CORES      (NUM_CORES),
      .NUM_QUEUES     (NUM_QUEUES),
      .DISPATCH_WINDOW(DISPATCH_WINDOW),
      .NUM_CONTEXTS   (NUM_CONTEXTS),
      .TREE_JOBS      (TREE_JOBS),
      .VERIFY         (VERIFY)
  ) u_dispatcher (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cmd_valid_i      (cmd_valid_i),
      .cmd_ready_o      (cmd_ready_o),
      .cmd_i            (cmd_i),
      .job_valid_o      (disp_cl_job_valid),
      .job_ready_i      (cl_disp_job_ready),
      .job_o            (disp_cl_job),
      .lane_busy_i      (cl_disp_lane_busy),
      .abort_o          (disp_cl_abort),
      .sts_valid_o      (disp_arb_sts_valid),
      .sts_ready_i      (arb_disp_sts_ready),
      .sts_o            (disp_arb_sts),
      .done_valid_i     (arb_disp_done_valid),
      .done_i           (arb_disp_done),
      .ctx_inval_valid_i(ctx_disp_inval_valid),
      .ctx_inval_slot_i (ctx_disp_inval_slot),
      .ctx_slot_valid_i (ctx_regs_slot_valid),
      .retry_evt_valid_o(disp_ras_retry_evt_valid),
      .retry_evt_o      (disp_ras_retry_evt),
      .idle_o           (disp_regs_idle),
      .issue_pending_o  (disp_regs_issue_pending),
      .win_count_o      (disp_regs_win_count),
      .win_valid_o      (disp_regs_win_valid),
      .win_running_o    (disp_regs_win_running),
      .lane_assigned_o  (disp_regs_lane_assigned),
      .job_taken_o      (disp_regs_job_taken),
      .job_aborted_o    (disp_regs_job_aborted),
      .bad_job_id_o     (disp_regs_bad_job_id),
      .vfy_busy_i       (arb_disp_vfy_busy),
      .vfy_kill_i       (arb_disp_vfy_kill),
      .vfy_alloc_valid_o(disp_arb_vfy_alloc_valid),
      .vfy_alloc_o      (disp_arb_vfy_alloc)
  );

  // ---------------------------------------------------------------------------------------------
  // Core clusters
  // ---------------------------------------------------------------------------------------------
  logic            [NUM_CORES-1:0]             cl_arb_rd_cmd_valid;
  logic            [NUM_CORES-1:0]             arb_cl_rd_cmd_ready;
  hce_rd_cmd_t     [NUM_CORES-1:0]             cl_arb_rd_cmd;
  logic            [NUM_CORES-1:0]             cl_arb_out_valid;
  logic            [NUM_CORES-1:0]             arb_cl_out_ready;
  hce_out_word_t   [NUM_CORES-1:0]             cl_arb_out;
  hce_ecc_evt_t    [NUM_CORES-1:0]             cl_ras_par_evt;
  hce_ecc_inj_t    [NUM_CORES-1:0]             regs_cl_par_inj;
  logic            [NUM_CORES-1:0]             cl_regs_par_inj_fired;
  hce_ecc_evt_t    [NUM_CORES-1:0]             cl_ras_mid_evt;
  hce_ecc_inj_t    [NUM_CORES-1:0]             regs_cl_mid_inj;
  hce_ecc_inj_t    [NUM_CORES-1:0]             regs_cl_sinj;  // silent fault (VERIFY)
  logic            [NUM_CORES-1:0]             cl_regs_mid_inj_fired;
  // Context-store port per core. The store is not integrated yet: requests are taken and no
  // response comes, so a session part that restores waits for ever (one-shot jobs and first
  // parts are unaffected).
  logic            [NUM_CORES-1:0]             cl_ctx_req_valid;
  logic            [NUM_CORES-1:0]             cl_ctx_req_ready;
  hce_ctx_req_t    [NUM_CORES-1:0]             cl_ctx_req;
  logic            [NUM_CORES-1:0]             ctx_cl_rsp_valid;
  hce_ctx_rsp_t    [NUM_CORES-1:0]             ctx_cl_rsp;
  // Key-store port per core (ACQUIRE, FETCH, RELEASE; answers, key beats, kills per lane).
  logic            [NUM_CORES-1:0]             cl_key_req_valid;
  logic            [NUM_CORES-1:0]             key_cl_req_ready;
  hce_key_req_t    [NUM_CORES-1:0]             cl_key_req;
  logic            [NUM_CORES-1:0]             key_cl_rsp_valid;
  hce_key_rsp_t    [NUM_CORES-1:0]             key_cl_rsp;
  logic            [NUM_CORES-1:0]             key_cl_beat_valid;
  logic            [NUM_CORES-1:0]             cl_key_beat_ready;
  hce_key_beat_t   [NUM_CORES-1:0]             key_cl_beat;
  logic            [NUM_CORES-1:0][WORD_W-1:0] key_cl_beat_data1;
  logic                                        ent_key_seed_valid;
  logic                                        key_ent_seed_ready;
  logic                                        key_ent_seed_req;
  logic                                        key_ent_seed_rep;
  logic            [NUM_CORES-1:0][ LANES-1:0] key_cl_kill;
  // Node-stack limit, RAS points and scrub control of the clusters (engine registers and RAS
  // event collector); the engine copy of REG_SCRUB_CTRL drives every engine-domain scrubber.
  logic            [NUM_CORES-1:0][       7:0] regs_cl_tree_limit;
  hce_ecc_inj_t    [NUM_CORES-1:0]             regs_cl_stack_inj;
  hce_ecc_evt_t    [NUM_CORES-1:0]             cl_ras_stack_evt;
  logic            [NUM_CORES-1:0]             cl_ras_stack_scrub_valid;
  logic            [NUM_CORES-1:0][      15:0] cl_ras_stack_scrub_addr;
  logic            [NUM_CORES-1:0]             cl_regs_stack_inj_fired;
  hce_scrub_ctrl_t                             regs_ctx_scrub;
  // Idle clock gating of the clusters: disable (engine registers), gated cycles per cluster
  logic                                        regs_cl_cg_disable;
  logic            [NUM_CORES-1:0]             cl_regs_cg_gated;
  // Masked Keccak: seed words to each core's PRNG, entropy state and time-out
  localparam int unsigned EntCntW = $clog2(NUM_CORES + 1);
  logic         [ NUM_CORES-1:0]                 ent_cl_seed_valid;
  logic         [ NUM_CORES-1:0]                 cl_ent_seed_ready;
  logic         [          63:0]                 ent_cl_seed;
  logic         [ NUM_CORES-1:0]                 cl_ent_seed_req;
  logic         [ NUM_CORES-1:0]                 cl_ent_seed_rep;
  logic         [ NUM_CORES-1:0]                 cl_ent_rnd_wait;
  logic         [ NUM_CORES-1:0]                 cl_ent_tmo;
  logic         [ NUM_CORES-1:0]                 ent_regs_seeded;
  logic         [ NUM_CORES-1:0]                 ent_regs_granted;
  logic         [   EntCntW-1:0]                 ent_regs_wait_cnt;
  logic         [   EntCntW-1:0]                 ent_regs_rep_cnt;
  logic         [          31:0]                 regs_cl_ent_timeout;
  logic         [          15:0]                 regs_cl_reseed_perms;


  // ---------------------------------------------------------------------------------------------
  // One read stream for both runs of a verified job (VERIFY): the copy's read commands are
  // dropped and the primary's beats go to both lanes. Without the option the clusters connect
  // straight to the read-command arbiter and the read-data FIFOs.
  // ---------------------------------------------------------------------------------------------
  logic         [ NUM_CORES-1:0]                 cl_fork_rd_cmd_valid;
  logic         [ NUM_CORES-1:0]                 fork_cl_rd_cmd_ready;
  hce_rd_cmd_t  [ NUM_CORES-1:0]                 cl_fork_rd_cmd;
  logic         [NumStreams-1:0]                 fork_cl_rd_valid;
  logic         [NumStreams-1:0]                 cl_fork_rd_ready;
  hce_rd_meta_t [NumStreams-1:0]                 fork_cl_rd_meta;
  logic         [NumStreams-1:0][AXI_DATA_W-1:0] fork_cl_rd_data;

  if (VERIFY) begin : gen_vfy_fork
    hce_vfy_fork #(
        .NUM_CORES (NUM_CORES),
        .AXI_DATA_W(AXI_DATA_W)
    ) u_vfy_fork (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .job_valid_i    (disp_cl_job_valid),
        .job_ready_i    (cl_disp_job_ready),
        .job_i          (disp_cl_job),
        .lane_busy_i    (cl_disp_lane_busy),
        .cl_cmd_valid_i (cl_fork_rd_cmd_valid),
        .cl_cmd_ready_o (fork_cl_rd_cmd_ready),
        .cl_cmd_i       (cl_fork_rd_cmd),
        .arb_cmd_valid_o(cl_arb_rd_cmd_valid),
        .arb_cmd_ready_i(arb_cl_rd_cmd_ready),
        .arb_cmd_o      (cl_arb_rd_cmd),
        .x_rd_valid_i   (rd_valid_i),
        .x_rd_ready_o   (rd_ready_o),
        .x_rd_meta_i    (rd_meta_i),
        .x_rd_data_i    (rd_data_i),
        .cl_rd_valid_o  (fork_cl_rd_valid),
        .cl_rd_ready_i  (cl_fork_rd_ready),
        .cl_rd_meta_o   (fork_cl_rd_meta),
        .cl_rd_data_o   (fork_cl_rd_data)
    );
  end else begin : gen_no_fork
    assign cl_arb_rd_cmd_valid  = cl_fork_rd_cmd_valid;
    assign fork_cl_rd_cmd_ready = arb_cl_rd_cmd_ready;
    assign cl_arb_rd_cmd        = cl_fork_rd_cmd;
    assign fork_cl_rd_valid     = rd_valid_i;
    assign rd_ready_o           = cl_fork_rd_ready;
    assign fork_cl_rd_meta      = rd_meta_i;
    assign fork_cl_rd_data      = rd_data_i;
  end

  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_cluster
    hce_cluster #(
        .SHA2_ROUNDS_PER_CYCLE(SHA2_ROUNDS_PER_CYCLE),
        .MASKED_KECCAK        (MASKED_KECCAK),
        .SILENT_INJ           (VERIFY),

        .CORE_ID   (c),
        .AXI_DATA_W(AXI_DATA_W),
        .TREE_JOBS (TREE_JOBS)
    ) u_cluster (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .job_valid_i        (disp_cl_job_valid[c]),
        .job_ready_o        (cl_disp_job_ready[c]),
        .job_i              (disp_cl_job),
        .lane_busy_o        (cl_disp_lane_busy[c]),
        .lane_sha256_o      (cl_regs_lane_sha256[c]),
        .rd_cmd_valid_o     (cl_fork_rd_cmd_valid[c]),
        .rd_cmd_ready_i     (fork_cl_rd_cmd_ready[c]),
        .rd_cmd_o           (cl_fork_rd_cmd[c]),
        .rd_valid_i         (fork_cl_rd_valid[2*c+:LANES]),
        .rd_ready_o         (cl_fork_rd_ready[2*c+:LANES]),
        .rd_meta_i          (fork_cl_rd_meta[2*c+:LANES]),
        .rd_data_i          (fork_cl_rd_data[2*c+:LANES]),
        .out_valid_o        (cl_arb_out_valid[c]),
        .out_ready_i        (arb_cl_out_ready[c]),
        .out_o              (cl_arb_out[c]),
        .out_hold_i         (arb_cl_vfy_hold[c]),
        .abort_i            (disp_cl_abort[c]),
        .par_evt_o          (cl_ras_par_evt[c]),
        .par_inj_i          (regs_cl_par_inj[c]),
        .par_inj_fired_o    (cl_regs_par_inj_fired[c]),
        .mid_evt_o          (cl_ras_mid_evt[c]),
        .mid_inj_i          (regs_cl_mid_inj[c]),
        .sinj_i             (regs_cl_sinj[c]),
        .mid_inj_fired_o    (cl_regs_mid_inj_fired[c]),
        .ctx_req_valid_o    (cl_ctx_req_valid[c]),
        .ctx_req_ready_i    (cl_ctx_req_ready[c]),
        .ctx_req_o          (cl_ctx_req[c]),
        .ctx_rsp_valid_i    (ctx_cl_rsp_valid[c]),
        .ctx_rsp_i          (ctx_cl_rsp[c]),
        .key_req_valid_o    (cl_key_req_valid[c]),
        .key_req_ready_i    (key_cl_req_ready[c]),
        .key_req_o          (cl_key_req[c]),
        .key_rsp_valid_i    (key_cl_rsp_valid[c]),
        .key_rsp_i          (key_cl_rsp[c]),
        .key_beat_valid_i   (key_cl_beat_valid[c]),
        .key_beat_ready_o   (cl_key_beat_ready[c]),
        .key_beat_i         (key_cl_beat[c]),
        .key_beat_data1_i   (key_cl_beat_data1[c]),
        .key_kill_i         (key_cl_kill[c]),
        .tree_limit_i       (regs_cl_tree_limit[c]),
        .stack_inj_i        (regs_cl_stack_inj[c]),
        .stack_inj_fired_o  (cl_regs_stack_inj_fired[c]),
        .stack_evt_o        (cl_ras_stack_evt[c]),
        .stack_scrub_i      (regs_ctx_scrub),
        .stack_scrub_valid_o(cl_ras_stack_scrub_valid[c]),
        .stack_scrub_addr_o (cl_ras_stack_scrub_addr[c]),
        .cg_disable_i       (regs_cl_cg_disable),
        .cg_gated_o         (cl_regs_cg_gated[c]),
        .seed_valid_i       (ent_cl_seed_valid[c]),
        .seed_ready_o       (cl_ent_seed_ready[c]),
        .seed_i             (ent_cl_seed),
        .seed_req_o         (cl_ent_seed_req[c]),
        .seed_rep_o         (cl_ent_seed_rep[c]),
        .reseed_perms_i     (regs_cl_reseed_perms),
        .ent_timeout_i      (regs_cl_ent_timeout),
        .rnd_wait_o         (cl_ent_rnd_wait[c]),
        .ent_tmo_o          (cl_ent_tmo[c])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // PRNG seeds (MASKED_KECCAK): entropy words to one requesting core at a time, round robin.
  // Without the option the cores never ask, and the crossing's words are not taken.
  // ---------------------------------------------------------------------------------------------
  // With MASKED_KECCAK the key store's PRNG (share split of key loads) is requester NUM_CORES,
  // after the cores; its repeated seed words count and raise ERR_CAUSE_ENTROPY like theirs.
  localparam int unsigned EntReqN = NUM_CORES + (MASKED_KECCAK ? 1 : 0);
  localparam int unsigned EntReqCntW = $clog2(EntReqN + 1);

  logic [   EntReqN-1:0] ent_req;
  logic [   EntReqN-1:0] ent_req_ready;
  logic [   EntReqN-1:0] ent_req_valid;
  logic [   EntReqN-1:0] ent_req_rep;
  logic [   EntReqN-1:0] ent_req_wait;
  logic [   EntReqN-1:0] ent_req_tmo;
  logic [   EntReqN-1:0] ent_req_seeded;
  logic [   EntReqN-1:0] ent_req_granted;
  logic [EntReqCntW-1:0] ent_req_wait_cnt;
  logic [EntReqCntW-1:0] ent_req_rep_cnt;

  if (MASKED_KECCAK) begin : gen_ent_key
    assign ent_req            = {key_ent_seed_req, cl_ent_seed_req};
    assign ent_req_ready      = {key_ent_seed_ready, cl_ent_seed_ready};
    assign ent_req_rep        = {key_ent_seed_rep, cl_ent_seed_rep};
    assign ent_req_wait       = {1'b0, cl_ent_rnd_wait};
    assign ent_req_tmo        = {1'b0, cl_ent_tmo};
    assign ent_key_seed_valid = ent_req_valid[NUM_CORES];
  end else begin : gen_ent_cores
    logic unused_key_ent;

    assign unused_key_ent     = ^{key_ent_seed_req, key_ent_seed_ready, key_ent_seed_rep};
    assign ent_req            = cl_ent_seed_req;
    assign ent_req_ready      = cl_ent_seed_ready;
    assign ent_req_rep        = cl_ent_seed_rep;
    assign ent_req_wait       = cl_ent_rnd_wait;
    assign ent_req_tmo        = cl_ent_tmo;
    assign ent_key_seed_valid = 1'b0;
  end

  assign ent_cl_seed_valid = ent_req_valid[NUM_CORES-1:0];
  assign ent_regs_seeded   = ent_req_seeded[NUM_CORES-1:0];
  assign ent_regs_granted  = ent_req_granted[NUM_CORES-1:0];
  // The key store never waits for a core's randomness, and one word is taken per cycle, so
  // both counts fit the cores' width.
  assign ent_regs_wait_cnt = EntCntW'(ent_req_wait_cnt);
  assign ent_regs_rep_cnt  = EntCntW'(ent_req_rep_cnt);

  hce_ent_dist #(
      .NUM_CORES(EntReqN)
  ) u_ent_dist (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ent_valid_i (ent_valid_i),
      .ent_ready_o (ent_ready_o),
      .ent_data_i  (ent_data_i),
      .seed_req_i  (ent_req),
      .seed_ready_i(ent_req_ready),
      .seed_valid_o(ent_req_valid),
      .seed_o      (ent_cl_seed),
      .seed_rep_i  (ent_req_rep),
      .rnd_wait_i  (ent_req_wait),
      .ent_tmo_i   (ent_req_tmo),
      .seeded_o    (ent_req_seeded),
      .granted_o   (ent_req_granted),
      .wait_cnt_o  (ent_req_wait_cnt),
      .rep_cnt_o   (ent_req_rep_cnt),
      .evt_pulse_o (ent_evt_o)
  );

  logic unused_ent_granted;
  assign unused_ent_granted = ^{ent_regs_granted, ent_req_seeded, ent_req_granted};

  // ---------------------------------------------------------------------------------------------
  // Read-command and output arbiters
  // ---------------------------------------------------------------------------------------------
  hce_rdcmd_arb #(
      .NUM_CORES(NUM_CORES)
  ) u_rdcmd_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cl_valid_i (cl_arb_rd_cmd_valid),
      .cl_ready_o (arb_cl_rd_cmd_ready),
      .cl_cmd_i   (cl_arb_rd_cmd),
      .out_valid_o(rd_cmd_valid_o),
      .out_ready_i(rd_cmd_ready_i),
      .out_o      (rd_cmd_o)
  );

  // Compare channels (VERIFY): allocated by the dispatcher, holds to the clusters, kills to
  // the dispatcher's lane aborts, fault reports to the engine registers' fault counters.
  logic           [NUM_CORES-1:0] arb_regs_vfy_fault_valid;
  hce_vfy_fault_t [NUM_CORES-1:0] arb_regs_vfy_fault;

  hce_out_arb #(
      .NUM_CORES(NUM_CORES),
      .VERIFY   (VERIFY)
  ) u_out_arb (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cl_valid_i       (cl_arb_out_valid),
      .cl_ready_o       (arb_cl_out_ready),
      .cl_word_i        (cl_arb_out),
      .sts_valid_i      (disp_arb_sts_valid),
      .sts_ready_o      (arb_disp_sts_ready),
      .sts_i            (disp_arb_sts),
      .out_valid_o      (out_valid_o),
      .out_ready_i      (out_ready_i),
      .out_o            (out_o),
      .rew_tgl_i        (rew_done_tgl_i),
      .spill_ret_gray_i (spill_ret_i),
      .done_valid_o     (arb_disp_done_valid),
      .done_o           (arb_disp_done),
      .vfy_alloc_valid_i(disp_arb_vfy_alloc_valid),
      .vfy_alloc_i      (disp_arb_vfy_alloc),
      .vfy_busy_o       (arb_disp_vfy_busy),
      .vfy_hold_o       (arb_cl_vfy_hold),
      .vfy_kill_o       (arb_disp_vfy_kill),
      .vfy_fault_valid_o(arb_regs_vfy_fault_valid),
      .vfy_fault_o      (arb_regs_vfy_fault)
  );

  // ---------------------------------------------------------------------------------------------
  // Engine registers and RAS events
  // ---------------------------------------------------------------------------------------------
  logic         [4*MAX_CORES+4+(MASKED_KECCAK ? 2 : 0):0] ras_regs_drop;
  hce_ecc_inj_t                                           regs_ctx_inj;
  logic                                                   ctx_regs_inj_fired;
  logic                                                   regs_ctx_inval_valid;
  logic         [                         CTX_SLOT_W-1:0] regs_ctx_inval_slot;
  hce_ecc_evt_t                                           ctx_ras_evt;
  logic                                                   ctx_ras_scrub_valid;
  logic         [                                   15:0] ctx_ras_scrub_addr;
  hce_ecc_inj_t                                           regs_key_inj;
  logic                                                   key_regs_inj_fired;
  logic         [                           NUM_KEYS-1:0] key_regs_slot_valid;
  logic         [                           NUM_KEYS-1:0] key_regs_slot_pending;
  hce_ecc_evt_t                                           key_ras_evt;
  logic                                                   key_ras_scrub_valid;
  logic         [                                   15:0] key_ras_scrub_addr;
  logic                                                   regs_key_inj_share1;
  logic                                                   key_ras_scrub1_valid;
  logic         [                                   15:0] key_ras_scrub1_addr;
  hce_ecc_evt_t                                           key_ras_evt1;

  // ---------------------------------------------------------------------------------------------
  // Key store: one request, answer and beat port per cluster
  // ---------------------------------------------------------------------------------------------
  hce_key_store #(
      .NUM_KEYS     (NUM_KEYS),
      .NUM_CORES    (NUM_CORES),
      .MASKED_KECCAK(MASKED_KECCAK)
  ) u_key_store (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .load_valid_i  (key_valid_i),
      .load_ready_o  (key_ready_o),
      .load_i        (key_i),
      .load_key1_i   (key1_i),
      .req_valid_i   (cl_key_req_valid),
      .req_ready_o   (key_cl_req_ready),
      .req_i         (cl_key_req),
      .rsp_valid_o   (key_cl_rsp_valid),
      .rsp_o         (key_cl_rsp),
      .beat_valid_o  (key_cl_beat_valid),
      .beat_ready_i  (cl_key_beat_ready),
      .beat_o        (key_cl_beat),
      .beat_data1_o  (key_cl_beat_data1),
      .key_kill_o    (key_cl_kill),
      .slot_valid_o  (key_regs_slot_valid),
      .slot_pending_o(key_regs_slot_pending),
      .init_done_o   (),
      .inj_i         (regs_key_inj),
      .inj_share1_i  (regs_key_inj_share1),
      .inj_fired_o   (key_regs_inj_fired),
      .scrub_i       (regs_ctx_scrub),
      .scrub_valid_o (key_ras_scrub_valid),
      .scrub_addr_o  (key_ras_scrub_addr),
      .evt_o         (key_ras_evt),
      .scrub1_valid_o(key_ras_scrub1_valid),
      .scrub1_addr_o (key_ras_scrub1_addr),
      .evt1_o        (key_ras_evt1),
      .seed_valid_i  (ent_key_seed_valid),
      .seed_ready_o  (key_ent_seed_ready),
      .seed_i        (ent_cl_seed),
      .seed_req_o    (key_ent_seed_req),
      .seed_rep_o    (key_ent_seed_rep)
  );

  // ---------------------------------------------------------------------------------------------
  // Context store: one request and one response port per cluster
  // ---------------------------------------------------------------------------------------------
  hce_ctx_store #(
      .NUM_CORES   (NUM_CORES),
      .NUM_CONTEXTS(NUM_CONTEXTS)
  ) u_ctx_store (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .req_valid_i        (cl_ctx_req_valid),
      .req_ready_o        (cl_ctx_req_ready),
      .req_i              (cl_ctx_req),
      .rsp_valid_o        (ctx_cl_rsp_valid),
      .rsp_o              (ctx_cl_rsp),
      .slot_valid_o       (ctx_regs_slot_valid),
      .inval_valid_o      (ctx_disp_inval_valid),
      .inval_slot_o       (ctx_disp_inval_slot),
      .csr_inval_valid_i  (regs_ctx_inval_valid),
      .csr_inval_slot_i   (regs_ctx_inval_slot),
      .init_done_o        (),
      .inj_i              (regs_ctx_inj),
      .inj_fired_o        (ctx_regs_inj_fired),
      .scrub_i            (regs_ctx_scrub),
      .evt_o              (ctx_ras_evt),
      .scrub_uncorr_o     (ctx_ras_scrub_valid),
      .scrub_uncorr_addr_o(ctx_ras_scrub_addr)
  );

  hce_eng_regs #(
      .NUM_CORES      (NUM_CORES),
      .DISPATCH_WINDOW(DISPATCH_WINDOW),
      .NUM_CONTEXTS   (NUM_CONTEXTS),
      .NUM_KEYS       (NUM_KEYS),
      .VERIFY         (VERIFY),
      .MASKED_KECCAK  (MASKED_KECCAK)
  ) u_eng_regs (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .req_valid_i         (csr_req_valid_i),
      .req_ready_o         (csr_req_ready_o),
      .req_i               (csr_req_i),
      .rsp_valid_o         (csr_rsp_valid_o),
      .rsp_ready_i         (csr_rsp_ready_i),
      .rsp_o               (csr_rsp_o),
      .disp_idle_i         (disp_regs_idle),
      .disp_issue_pending_i(disp_regs_issue_pending),
      .disp_win_count_i    (disp_regs_win_count),
      .disp_win_valid_i    (disp_regs_win_valid),
      .disp_win_running_i  (disp_regs_win_running),
      .disp_lane_assigned_i(disp_regs_lane_assigned),
      .disp_job_taken_i    (disp_regs_job_taken),
      .disp_job_aborted_i  (disp_regs_job_aborted),
      .disp_bad_job_id_i   (disp_regs_bad_job_id),
      .arb_done_valid_i    (arb_disp_done_valid),
      .arb_done_status_i   (arb_disp_done.status),
      .cl_lane_busy_i      (cl_disp_lane_busy),
      .cl_lane_sha256_i    (cl_regs_lane_sha256),
      .ras_drop_i          (ras_regs_drop),
      .par_inj_o           (regs_cl_par_inj),
      .par_inj_fired_i     (cl_regs_par_inj_fired),
      .mid_inj_o           (regs_cl_mid_inj),
      .sinj_o              (regs_cl_sinj),
      .mid_inj_fired_i     (cl_regs_mid_inj_fired),
      .ctx_inj_o           (regs_ctx_inj),
      .ctx_inj_fired_i     (ctx_regs_inj_fired),
      .key_inj_o           (regs_key_inj),
      .key_inj_share1_o    (regs_key_inj_share1),
      .key_inj_fired_i     (key_regs_inj_fired),
      .stack_inj_o         (regs_cl_stack_inj),
      .stack_inj_fired_i   (cl_regs_stack_inj_fired),
      .inj_allow_i         (inj_allow_i),
      .scrub_o             (regs_ctx_scrub),
      .ctx_inval_valid_o   (regs_ctx_inval_valid),
      .ctx_inval_slot_o    (regs_ctx_inval_slot),
      .ctx_slot_valid_i    (ctx_regs_slot_valid),
      .key_slot_valid_i    (key_regs_slot_valid),
      .key_slot_pending_i  (key_regs_slot_pending),
      .tree_limit_o        (regs_cl_tree_limit),
      .cg_disable_o        (regs_cl_cg_disable),
      .cl_cg_gated_i       (cl_regs_cg_gated),
      .vfy_fault_valid_i   (arb_regs_vfy_fault_valid),
      .vfy_fault_i         (arb_regs_vfy_fault),
      .ent_seeded_i        (ent_regs_seeded),
      .ent_pending_i       (cl_ent_seed_req),
      .ent_wait_i          (cl_ent_rnd_wait),
      .ent_wait_cnt_i      (ent_regs_wait_cnt),
      .ent_rep_cnt_i       (ent_regs_rep_cnt),
      .ent_timeout_o       (regs_cl_ent_timeout),
      .reseed_perms_o      (regs_cl_reseed_perms)
  );

  hce_ras_evt_arb #(
      .NUM_CORES    (NUM_CORES),
      .MASKED_KECCAK(MASKED_KECCAK)
  ) u_ras_evt_arb (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .par_evt_i          (cl_ras_par_evt),
      .ctx_evt_i          (ctx_ras_evt),
      .ctx_scrub_valid_i  (ctx_ras_scrub_valid),
      .ctx_scrub_addr_i   (ctx_ras_scrub_addr),
      .retry_evt_valid_i  (disp_ras_retry_evt_valid),
      .retry_evt_i        (disp_ras_retry_evt),
      .key_evt_i          (key_ras_evt),
      .key_scrub_valid_i  (key_ras_scrub_valid),
      .key_scrub_addr_i   (key_ras_scrub_addr),
      .key1_evt_i         (key_ras_evt1),
      .key1_scrub_valid_i (key_ras_scrub1_valid),
      .key1_scrub_addr_i  (key_ras_scrub1_addr),
      .stack_evt_i        (cl_ras_stack_evt),
      .stack_scrub_valid_i(cl_ras_stack_scrub_valid),
      .stack_scrub_addr_i (cl_ras_stack_scrub_addr),
      .mid_evt_i          (cl_ras_mid_evt),
      .out_valid_o        (ras_valid_o),
      .out_ready_i        (ras_ready_i),
      .out_o              (ras_o),
      .drop_o             (ras_regs_drop)
  );

endmodule
