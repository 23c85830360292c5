// hce_dispatcher: engine job window, lane placement, retry and residency (eclk).
// Function : takes engine commands from the job FIFO into the job window (hce_disp_win), where
//            jobs of a queue start in SQ order and jobs on one context one at a time. The
//            selection (hce_disp_sel) takes the oldest job that may start and has a target:
//            SHA-224/256-class jobs pair on the free lane beside another such job before they
//            take an idle core, every other job takes lane 0 of an idle core, and a job prefers
//            the core-lane that holds its context (hce_disp_res). The issue register
//            (hce_disp_issue) offers the job to its core. A STATUS word that passed the output
//            arbiter frees the entry and its lane; ST_RETRY sends the job back to the window with
//            its retry bit, and the retry (or the abort of a job before its retry) pulses a
//            corrected state-bank event. Residency counts only for slots valid in the store.
//            VERIFY: a verified job takes a primary and a copy target on two cores and a free
//            compare channel in one decision; the channel is allocated (vfy_alloc_*) in the
//            cycle after, when the primary is offered; the copy follows VFY_LAG cycles after
//            the primary's take. A channel's kill pulse (vfy_kill_i) is a lane abort.
// Latency  : a job that can start at once (nothing in the window eligible, a target free) is
//            offered to its core in the cycle after it leaves the job FIFO (bypass into the
//            issue register); otherwise after its window write and selection, from two cycles.
// Handshake: cmd_*, job_* (one valid per core, shared payload) and sts_* are valid/ready;
//            done_*, ctx_inval_* and retry_evt_* are pulses; abort_o is a one-cycle pulse per
//            lane.
module hce_dispatcher
  import hce_pkg::*;
  import hce_disp_pkg::*;
#(
    parameter int unsigned NUM_CORES = 4,
    parameter int unsigned NUM_QUEUES = 8,
    parameter int unsigned DISPATCH_WINDOW = 16,
    parameter int unsigned NUM_CONTEXTS = 64,
    parameter int unsigned TREE_JOBS = 1,  // tree contexts per core (1 or 2)
    parameter bit VERIFY = 0,  // recomputation: copies and compare channels
    localparam int unsigned WinIdxW = $clog2(DISPATCH_WINDOW),
    localparam int unsigned WinCntW = $clog2(DISPATCH_WINDOW + 1)
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    // Engine commands from the job FIFO
    input  logic                                            cmd_valid_i,
    output logic                                            cmd_ready_o,
    input  hce_eng_cmd_t                                    cmd_i,
    // Core jobs to the clusters: one valid per core, one shared payload
    output logic           [      NUM_CORES-1:0]            job_valid_o,
    input  logic           [      NUM_CORES-1:0]            job_ready_i,
    output hce_core_job_t                                   job_o,
    // Cluster lane state and lane abort
    input  logic           [      NUM_CORES-1:0][LANES-1:0] lane_busy_i,
    output logic           [      NUM_CORES-1:0][LANES-1:0] abort_o,
    // ST_ABORTED status words of jobs that never ran, to the output arbiter
    output logic                                            sts_valid_o,
    input  logic                                            sts_ready_i,
    output hce_out_word_t                                   sts_o,
    // STATUS words that left the output arbiter: frees the job's entry, or retries the job
    input  logic                                            done_valid_i,
    input  hce_done_t                                       done_i,
    // Context-store invalidations: drop the slot's residency
    input  logic                                            ctx_inval_valid_i,
    input  logic           [     CTX_SLOT_W-1:0]            ctx_inval_slot_i,
    // Context-store slot valid bits (level): residency counts only for a valid slot
    input  logic           [   NUM_CONTEXTS-1:0]            ctx_slot_valid_i,
    // Corrected state-bank event of each retried job, to the RAS event collector
    output logic                                            retry_evt_valid_o,
    output hce_ras_evt_t                                    retry_evt_o,
    // State for the engine registers
    output logic                                            idle_o,
    output logic                                            issue_pending_o,
    output logic           [        WinCntW-1:0]            win_count_o,
    output logic           [DISPATCH_WINDOW-1:0]            win_valid_o,
    output logic           [DISPATCH_WINDOW-1:0]            win_running_o,
    output logic           [      NUM_CORES-1:0][LANES-1:0] lane_assigned_o,
    output logic                                            job_taken_o,
    output logic                                            job_aborted_o,
    output logic                                            bad_job_id_o,
    // Recomputation (VERIFY; inputs ignored and outputs zero otherwise)
    input  logic           [      NUM_CORES-1:0]            vfy_busy_i,
    input  logic           [      NUM_CORES-1:0][LANES-1:0] vfy_kill_i,
    output logic                                            vfy_alloc_valid_o,
    output hce_vfy_alloc_t                                  vfy_alloc_o
);

  if (NUM_CORES < 1 || NUM_CORES > MAX_CORES) begin : gen_err_cores
    $error("hce_dispatcher: NUM_CORES must be 1..4");
  end
  if (NUM_QUEUES < 1 || NUM_QUEUES > MAX_QUEUES) begin : gen_err_queues
    $error("hce_dispatcher: NUM_QUEUES must be 1..8");
  end
  if (DISPATCH_WINDOW < 4 || DISPATCH_WINDOW > MAX_WINDOW) begin : gen_err_window
    $error("hce_dispatcher: DISPATCH_WINDOW must be 4..16");
  end
  if (NUM_CONTEXTS < 1 || NUM_CONTEXTS > 256) begin : gen_err_contexts
    $error("hce_dispatcher: NUM_CONTEXTS must be 1..256");
  end
  if (VERIFY && NUM_CORES < 2) begin : gen_err_verify
    $error("hce_dispatcher: VERIFY needs at least 2 cores");
  end

  localparam int unsigned NumTgt = NUM_CORES * LANES;
  localparam int unsigned CoreIdxW = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1;

  // Window -> selection, residency
  logic                                                     alloc;
  logic          [        WinIdxW-1:0]                      alloc_idx;
  hce_core_job_t                                            alloc_job;
  logic                                                     alloc_ord_ok;
  logic                                                     alloc_pairs;
  logic          [DISPATCH_WINDOW-1:0]                      ent_ord_ok;
  logic          [DISPATCH_WINDOW-1:0]                      ent_pairs;
  logic          [DISPATCH_WINDOW-1:0][DISPATCH_WINDOW-1:0] older;
  hce_core_job_t [DISPATCH_WINDOW-1:0]                      ent_job;
  logic          [      NUM_CORES-1:0][          LANES-1:0] release_lanes;
  logic          [      NUM_CORES-1:0][          LANES-1:0] rec_set;
  hce_res_key_t                                             rec_set_key;
  logic                                                     rec_set_wide;
  hce_res_key_t                                             alloc_key;
  logic                                                     alloc_restores;
  hce_res_key_t  [DISPATCH_WINDOW-1:0]                      ent_key;
  logic          [DISPATCH_WINDOW-1:0]                      ent_restores;
  logic                                                     fill_ctx_user;
  // Residency -> selection
  logic          [DISPATCH_WINDOW-1:0][         NumTgt-1:0] ent_hit;
  logic          [         NumTgt-1:0]                      alloc_hit;
  // Selection -> window, issue, residency
  logic                                                     fill;
  logic          [DISPATCH_WINDOW-1:0]                      fill_ent;
  logic                                                     fill_bypass;
  logic          [      NUM_CORES-1:0][          LANES-1:0] fill_tgt;
  logic          [       CoreIdxW-1:0]                      fill_core;
  logic          [      LANE_ID_W-1:0]                      fill_lane;
  logic                                                     fill_pairs;
  hce_core_job_t                                            fill_job;
  // Issue -> window, selection
  logic          [DISPATCH_WINDOW-1:0]                      accept_ent;
  logic                                                     iss_free;
  logic          [      NUM_CORES-1:0][          LANES-1:0] lane_assigned;
  logic          [      NUM_CORES-1:0][          LANES-1:0] lane_pairs;
  // Recomputation
  hce_job_vfy_t                                             alloc_vfy;
  hce_job_vfy_t  [DISPATCH_WINDOW-1:0]                      ent_vfy;
  logic                                                     vfy_ch_free;
  logic                                                     fill_vfy;
  logic          [      NUM_CORES-1:0][          LANES-1:0] fill_cpy_tgt;
  logic          [       CoreIdxW-1:0]                      fill_cpy_core;
  logic          [      LANE_ID_W-1:0]                      fill_cpy_lane;
  hce_job_vfy_t                                             fill_jvfy;
  logic          [      NUM_CORES-1:0][          LANES-1:0] win_abort;

  hce_disp_win #(
      .NUM_CORES      (NUM_CORES),
      .NUM_QUEUES     (NUM_QUEUES),
      .DISPATCH_WINDOW(DISPATCH_WINDOW),
      .VERIFY         (VERIFY)
  ) u_win (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cmd_valid_i      (cmd_valid_i),
      .cmd_ready_o      (cmd_ready_o),
      .cmd_i            (cmd_i),
      .alloc_o          (alloc),
      .alloc_idx_o      (alloc_idx),
      .alloc_job_o      (alloc_job),
      .alloc_ord_ok_o   (alloc_ord_ok),
      .alloc_pairs_o    (alloc_pairs),
      .alloc_key_o      (alloc_key),
      .alloc_restores_o (alloc_restores),
      .alloc_vfy_o      (alloc_vfy),
      .ent_ord_ok_o     (ent_ord_ok),
      .ent_pairs_o      (ent_pairs),
      .older_o          (older),
      .ent_job_o        (ent_job),
      .ent_key_o        (ent_key),
      .ent_restores_o   (ent_restores),
      .ent_vfy_o        (ent_vfy),
      .fill_ent_i       (fill_ent),
      .fill_bypass_i    (fill_bypass),
      .fill_core_i      (fill_core),
      .fill_lane_i      (fill_lane),
      .fill_cpy_core_i  (fill_cpy_core),
      .fill_cpy_lane_i  (fill_cpy_lane),
      .accept_ent_i     (accept_ent),
      .done_valid_i     (done_valid_i),
      .done_i           (done_i),
      .release_o        (release_lanes),
      .rec_set_o        (rec_set),
      .rec_set_key_o    (rec_set_key),
      .rec_set_wide_o   (rec_set_wide),
      .abort_o          (win_abort),
      .sts_valid_o      (sts_valid_o),
      .sts_ready_i      (sts_ready_i),
      .sts_o            (sts_o),
      .retry_evt_valid_o(retry_evt_valid_o),
      .retry_evt_o      (retry_evt_o),
      .ent_valid_o      (win_valid_o),
      .ent_running_o    (win_running_o),
      .win_count_o      (win_count_o),
      .job_taken_o      (job_taken_o),
      .job_aborted_o    (job_aborted_o),
      .bad_job_id_o     (bad_job_id_o)
  );

  // A job that uses its context slot and may write it drops the slot's residency wherever it
  // is issued; a CHAIN or TREE job only reads its slot, so the slot's other records stay (a job
  // issued to a core still drops that core's records).
  assign fill_ctx_user = fill && !job_reads_ctx_only(
      fill_job.op
  ) && job_uses_ctx(
      fill_job.op, fill_job.flags.first, fill_job.flags.last, fill_job.flags.squeeze
  );

  hce_disp_res #(
      .NUM_CORES      (NUM_CORES),
      .DISPATCH_WINDOW(DISPATCH_WINDOW),
      .NUM_CONTEXTS   (NUM_CONTEXTS)
  ) u_res (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .rec_set_i        (rec_set),
      .rec_set_key_i    (rec_set_key),
      .rec_set_wide_i   (rec_set_wide),
      .fill_tgt_i       (fill_tgt),
      .fill_pairs_i     (fill_pairs),
      .fill_ctx_user_i  (fill_ctx_user),
      .fill_slot_i      (fill_job.ctx_slot),
      .ctx_inval_valid_i(ctx_inval_valid_i),
      .ctx_inval_slot_i (ctx_inval_slot_i),
      .ctx_slot_valid_i (ctx_slot_valid_i),
      .alloc_i          (alloc),
      .alloc_idx_i      (alloc_idx),
      .alloc_key_i      (alloc_key),
      .alloc_restores_i (alloc_restores),
      .ent_key_i        (ent_key),
      .ent_restores_i   (ent_restores),
      .ent_hit_o        (ent_hit),
      .alloc_hit_o      (alloc_hit)
  );

  hce_disp_sel #(
      .NUM_CORES      (NUM_CORES),
      .DISPATCH_WINDOW(DISPATCH_WINDOW),
      .TREE_JOBS      (TREE_JOBS),
      .VERIFY         (VERIFY)
  ) u_sel (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ent_ord_ok_i   (ent_ord_ok),
      .ent_pairs_i    (ent_pairs),
      .older_i        (older),
      .ent_job_i      (ent_job),
      .ent_hit_i      (ent_hit),
      .ent_vfy_i      (ent_vfy),
      .alloc_i        (alloc),
      .alloc_ord_ok_i (alloc_ord_ok),
      .alloc_pairs_i  (alloc_pairs),
      .alloc_job_i    (alloc_job),
      .alloc_hit_i    (alloc_hit),
      .alloc_vfy_i    (alloc_vfy),
      .vfy_ch_free_i  (vfy_ch_free),
      .lane_busy_i    (lane_busy_i),
      .lane_assigned_i(lane_assigned),
      .lane_pairs_i   (lane_pairs),
      .iss_free_i     (iss_free),
      .fill_o         (fill),
      .fill_ent_o     (fill_ent),
      .fill_bypass_o  (fill_bypass),
      .fill_tgt_o     (fill_tgt),
      .fill_core_o    (fill_core),
      .fill_lane_o    (fill_lane),
      .fill_pairs_o   (fill_pairs),
      .fill_job_o     (fill_job),
      .fill_vfy_o     (fill_vfy),
      .fill_cpy_tgt_o (fill_cpy_tgt),
      .fill_cpy_core_o(fill_cpy_core),
      .fill_cpy_lane_o(fill_cpy_lane),
      .fill_jvfy_o    (fill_jvfy)
  );

  hce_disp_issue #(
      .NUM_CORES      (NUM_CORES),
      .DISPATCH_WINDOW(DISPATCH_WINDOW),
      .VERIFY         (VERIFY)
  ) u_issue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .fill_i         (fill),
      .fill_core_i    (fill_core),
      .fill_tgt_i     (fill_tgt),
      .fill_pairs_i   (fill_pairs),
      .fill_job_i     (fill_job),
      .fill_vfy_i     (fill_vfy),
      .fill_cpy_core_i(fill_cpy_core),
      .fill_cpy_lane_i(fill_cpy_lane),
      .release_i      (release_lanes),
      .job_valid_o    (job_valid_o),
      .job_ready_i    (job_ready_i),
      .job_o          (job_o),
      .accept_ent_o   (accept_ent),
      .iss_free_o     (iss_free),
      .iss_valid_o    (issue_pending_o),
      .lane_assigned_o(lane_assigned),
      .lane_pairs_o   (lane_pairs)
  );

  assign idle_o          = !(|win_valid_o);
  assign lane_assigned_o = lane_assigned;

  // ---------------------------------------------------------------------------------------------
  // Compare channels (VERIFY). The channel is chosen in the decision's cycle among those not
  // busy and not being allocated (busy rises in the cycle after the allocation) and allocated
  // from a register in the next cycle, while the primary is offered: the channel's record is
  // in place long before the primary's first output word. A kill pulse of a channel aborts the
  // lane like a queue abort (registered, one cycle later).
  // ---------------------------------------------------------------------------------------------
  if (VERIFY) begin : gen_vfy
    logic                                      alloc_valid_q;
    hce_vfy_alloc_t                            alloc_q;
    logic           [NUM_CORES-1:0]            ch_avail;
    logic           [ VFY_CH_W-1:0]            ch_pick;
    logic           [NUM_CORES-1:0][LANES-1:0] kill_q;

    always_comb begin
      ch_avail = ~vfy_busy_i;
      if (alloc_valid_q) ch_avail[alloc_q.chan] = 1'b0;
      ch_pick = '0;
      for (int k = NUM_CORES - 1; k >= 0; k--) begin
        if (ch_avail[k]) ch_pick = VFY_CH_W'(k);
      end
    end
    assign vfy_ch_free = |ch_avail;
    logic unused_cpy_tgt;  // the copy's lane is in fill_tgt (reserved with the primary's)
    assign unused_cpy_tgt = ^{fill_cpy_tgt, fill_jvfy.en};

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        alloc_valid_q <= 1'b0;
        kill_q        <= '0;
      end else begin
        alloc_valid_q <= fill_vfy;
        kill_q        <= vfy_kill_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (fill_vfy) begin
        alloc_q.chan     <= ch_pick;
        alloc_q.job_id   <= fill_job.job_id;
        alloc_q.prm_core <= CORE_ID_W'(fill_core);
        alloc_q.prm_lane <= fill_lane;
        alloc_q.cpy_core <= CORE_ID_W'(fill_cpy_core);
        alloc_q.cpy_lane <= fill_cpy_lane;
        alloc_q.tmo      <= fill_jvfy.cfg.tmo;
      end
    end

    assign vfy_alloc_valid_o = alloc_valid_q;
    assign vfy_alloc_o       = alloc_q;
    assign abort_o           = win_abort | kill_q;
  end else begin : gen_no_vfy
    logic unused_vfy;
    assign unused_vfy        = ^{vfy_busy_i, vfy_kill_i, fill_vfy, fill_cpy_tgt, fill_jvfy};
    assign vfy_ch_free       = 1'b0;
    assign vfy_alloc_valid_o = 1'b0;
    assign vfy_alloc_o       = '0;
    assign abort_o           = win_abort;
  end

endmodule
