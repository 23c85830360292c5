// hce_disp_win: job window of the dispatcher (eclk).
// Function : the job table in flops, one entry per job id, with the ordering relations as bit
//            matrices (arrival order, same queue, same context). Takes engine commands: a job
//            allocates its entry with out_len resolved, an abort ends the masked queues' waiting
//            jobs with ST_ABORTED words from a status register and pulses the lane abort of
//            their running ones. Reports per entry whether its order allows it to start. A
//            STATUS word that passed the output arbiter frees the entry and its lane, except
//            ST_RETRY, which sends it back to WAIT with the core job's retry bit set (relations
//            kept), or to ABORT if its queue was aborted since it entered; ST_OK of a job that
//            saves its context yields a residency record.
//            VERIFY: an entry keeps the job's recomputation stamp and its copy's core and lane;
//            its final STATUS word (from the compare channel) releases both lanes, a lane abort
//            goes to both, and a verified job writes no residency record.
// Latency  : an entering job is in the table the cycle after its FIFO handshake; the ordering
//            state of the entering job is combinational for the bypass into the issue register.
// Handshake: cmd_* and sts_* are valid/ready; done_*, fill_*, accept_* and abort_o are pulses;
//            retry_evt_* is a registered pulse in the first cycle a retried job is offered, or
//            its ST_ABORTED word is in the status register if it was aborted before its retry.
module hce_disp_win
  import hce_pkg::*;
  import hce_disp_pkg::*;
#(
    parameter int unsigned NUM_CORES = 4,
    parameter int unsigned NUM_QUEUES = 8,
    parameter int unsigned DISPATCH_WINDOW = 16,
    parameter bit VERIFY = 0,  // recomputation: two lanes per verified entry
    localparam int unsigned WinIdxW = $clog2(DISPATCH_WINDOW),
    localparam int unsigned WinCntW = $clog2(DISPATCH_WINDOW + 1),
    localparam int unsigned CoreIdxW = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1
) (
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    // Engine commands from the job FIFO
    input  logic                                                     cmd_valid_i,
    output logic                                                     cmd_ready_o,
    input  hce_eng_cmd_t                                             cmd_i,
    // Entering job: entry, core job, order and class (to the selection and residency table)
    output logic                                                     alloc_o,
    output logic          [        WinIdxW-1:0]                      alloc_idx_o,
    output hce_core_job_t                                            alloc_job_o,
    output logic                                                     alloc_ord_ok_o,
    output logic                                                     alloc_pairs_o,
    output hce_res_key_t                                             alloc_key_o,
    output logic                                                     alloc_restores_o,
    output hce_job_vfy_t                                             alloc_vfy_o,
    // Window entries: order allows the start, pairing class, arrival order, core jobs
    output logic          [DISPATCH_WINDOW-1:0]                      ent_ord_ok_o,
    output logic          [DISPATCH_WINDOW-1:0]                      ent_pairs_o,
    output logic          [DISPATCH_WINDOW-1:0][DISPATCH_WINDOW-1:0] older_o,
    output hce_core_job_t [DISPATCH_WINDOW-1:0]                      ent_job_o,
    // Window entries' context keys, and whether each starts from a saved context
    output hce_res_key_t  [DISPATCH_WINDOW-1:0]                      ent_key_o,
    output logic          [DISPATCH_WINDOW-1:0]                      ent_restores_o,
    // Window entries' recomputation stamps (zero without VERIFY)
    output hce_job_vfy_t  [DISPATCH_WINDOW-1:0]                      ent_vfy_o,
    // Issue decision: the window entry taken (one-hot) or the entering job (bypass), target
    input  logic          [DISPATCH_WINDOW-1:0]                      fill_ent_i,
    input  logic                                                     fill_bypass_i,
    input  logic          [       CoreIdxW-1:0]                      fill_core_i,
    input  logic          [      LANE_ID_W-1:0]                      fill_lane_i,
    input  logic          [       CoreIdxW-1:0]                      fill_cpy_core_i,
    input  logic          [      LANE_ID_W-1:0]                      fill_cpy_lane_i,
    // The issue register's job was taken by its core
    input  logic          [DISPATCH_WINDOW-1:0]                      accept_ent_i,
    // STATUS words that left the output arbiter
    input  logic                                                     done_valid_i,
    input  hce_done_t                                                done_i,
    // Ends: lane assignment to release, residency record to write
    output logic          [      NUM_CORES-1:0][          LANES-1:0] release_o,
    output logic          [      NUM_CORES-1:0][          LANES-1:0] rec_set_o,
    output hce_res_key_t                                             rec_set_key_o,
    output logic                                                     rec_set_wide_o,
    // Lane abort pulses to the clusters
    output logic          [      NUM_CORES-1:0][          LANES-1:0] abort_o,
    // ST_ABORTED status words of jobs that never ran, to the output arbiter
    output logic                                                     sts_valid_o,
    input  logic                                                     sts_ready_i,
    output hce_out_word_t                                            sts_o,
    // Corrected state-bank event of a retried job, to the RAS event collector
    output logic                                                     retry_evt_valid_o,
    output hce_ras_evt_t                                             retry_evt_o,
    // Window state
    output logic          [DISPATCH_WINDOW-1:0]                      ent_valid_o,
    output logic          [DISPATCH_WINDOW-1:0]                      ent_running_o,
    output logic          [        WinCntW-1:0]                      win_count_o,
    output logic                                                     job_taken_o,
    output logic                                                     job_aborted_o,
    output logic                                                     bad_job_id_o
);

  if (NUM_CORES < 1 || NUM_CORES > MAX_CORES) begin : gen_err_cores
    $error("hce_disp_win: NUM_CORES must be 1..4");
  end
  if (NUM_QUEUES < 1 || NUM_QUEUES > MAX_QUEUES) begin : gen_err_queues
    $error("hce_disp_win: NUM_QUEUES must be 1..8");
  end
  if (DISPATCH_WINDOW < 4 || DISPATCH_WINDOW > MAX_WINDOW) begin : gen_err_window
    $error("hce_disp_win: DISPATCH_WINDOW must be 4..16");
  end

  localparam int unsigned ParLaneW = 5;  // DET_PAR_LANE field: state-bank lane 0..24

  // ---------------------------------------------------------------------------------------------
  // Job table
  // ---------------------------------------------------------------------------------------------
  hce_ent_state_e ent_state_q[DISPATCH_WINDOW];
  hce_ent_state_e ent_state_d[DISPATCH_WINDOW];
  logic [DISPATCH_WINDOW-1:0] ent_abort_q;  // lane abort pulse pending (sent once it runs)
  logic [DISPATCH_WINDOW-1:0] ent_abort_d;
  // Sticky: the job's queue was aborted after the job entered. Unlike ent_abort_q it stays set
  // after the lane abort pulse, so an ST_RETRY word that arrives later (the cluster ignored the
  // pulse because its STATUS word was already ST_RETRY) still ends the job ST_ABORTED.
  logic [DISPATCH_WINDOW-1:0] ent_aborted_q;
  logic [DISPATCH_WINDOW-1:0] ent_aborted_d;
  hce_core_job_t [DISPATCH_WINDOW-1:0] ent_job_q;
  logic [DISPATCH_WINDOW-1:0] ent_ctx_user_q;  // holds its context slot in the window
  logic [DISPATCH_WINDOW-1:0] ent_ctx_rdonly_q;  // ... and only reads it (CHAIN, TREE)
  logic [DISPATCH_WINDOW-1:0] ent_saves_q;  // writes its context back (residency on ST_OK)
  logic [DISPATCH_WINDOW-1:0] ent_pairs_q;  // SHA-224/256 class
  logic [DISPATCH_WINDOW-1:0] ent_restores_q;  // starts from a saved context
  logic [QID_W-1:0] ent_queue_q[DISPATCH_WINDOW];
  logic [CoreIdxW-1:0] ent_core_q[DISPATCH_WINDOW];  // core of the current (or last) attempt
  logic [LANE_ID_W-1:0] ent_lane_q[DISPATCH_WINDOW];
  logic [ParLaneW-1:0] ent_par_lane_q[DISPATCH_WINDOW];  // bank lane of the first attempt
  logic ent_par_mid_q[DISPATCH_WINDOW];  // ... or midstate word (DET_PAR_MID_BIT)
  // Recomputation (VERIFY): the stamp, and the copy's core and lane of the current attempt.
  hce_job_vfy_t [DISPATCH_WINDOW-1:0] ent_vfy_q;
  logic [CoreIdxW-1:0] ent_cpy_core_q[DISPATCH_WINDOW];
  logic [LANE_ID_W-1:0] ent_cpy_lane_q[DISPATCH_WINDOW];
  logic [DISPATCH_WINDOW-1:0] ent_vfy;  // the entry's job is verified

  // Ordering relations, row i against column j:
  //   older_q[i][j]     entry i arrived before entry j
  //   blk_queue_q[i][j] entry j is older than i and of the same queue
  //   blk_ctx_q[i][j]   entry j is older than i and uses the same context as i
  // A row is written when its entry is allocated; the column of that entry is cleared in every
  // other row at the same time, since the new job is younger than all of them. A retried entry
  // keeps its rows and columns: it is still older than every job that entered after it.
  logic [DISPATCH_WINDOW-1:0][DISPATCH_WINDOW-1:0] older_q;
  logic [DISPATCH_WINDOW-1:0][DISPATCH_WINDOW-1:0] older_d;
  logic [DISPATCH_WINDOW-1:0][DISPATCH_WINDOW-1:0] blk_queue_q;
  logic [DISPATCH_WINDOW-1:0][DISPATCH_WINDOW-1:0] blk_queue_d;
  logic [DISPATCH_WINDOW-1:0][DISPATCH_WINDOW-1:0] blk_ctx_q;
  logic [DISPATCH_WINDOW-1:0][DISPATCH_WINDOW-1:0] blk_ctx_d;

  always_comb begin
    for (int unsigned i = 0; i < DISPATCH_WINDOW; i++) begin
      ent_vfy[i] = VERIFY && ent_vfy_q[i].en;
    end
  end

  logic [DISPATCH_WINDOW-1:0] ent_valid;
  logic [DISPATCH_WINDOW-1:0] ent_waiting;
  logic [DISPATCH_WINDOW-1:0] ent_issue;
  logic [DISPATCH_WINDOW-1:0] ent_running;
  logic [DISPATCH_WINDOW-1:0] ent_need_sts;
  logic [DISPATCH_WINDOW-1:0] ent_endable;  // its STATUS word may pass: RUN or STATUS

  always_comb begin
    for (int unsigned i = 0; i < DISPATCH_WINDOW; i++) begin
      ent_valid[i]    = (ent_state_q[i] != ENT_FREE);
      ent_waiting[i]  = (ent_state_q[i] == ENT_WAIT);
      ent_issue[i]    = (ent_state_q[i] == ENT_ISSUE);
      ent_running[i]  = (ent_state_q[i] == ENT_RUN);
      ent_need_sts[i] = (ent_state_q[i] == ENT_ABORT);
      ent_endable[i]  = ent_running[i] || (ent_state_q[i] == ENT_STATUS);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Command intake: a job allocates the entry of its job id; an abort is taken at once
  // ---------------------------------------------------------------------------------------------
  logic               cmd_is_job;
  logic               cmd_id_in_range;
  logic [WinIdxW-1:0] alloc_idx;
  logic               alloc;
  logic               abort_cmd;
  logic               bad_id_drop;
  logic               alloc_ctx_user;
  logic               alloc_ctx_rdonly;
  logic               alloc_saves;
  logic               alloc_pairs;
  logic               alloc_restores;
  logic               alloc_keeps_mid;

  assign cmd_is_job = (cmd_i.kind == ENG_CMD_JOB);
  assign cmd_id_in_range = (32'(cmd_i.job.job_id) < DISPATCH_WINDOW);
  assign alloc_idx = cmd_i.job.job_id[WinIdxW-1:0];
  // An entry still in use (its STATUS word not yet sent) stalls the job FIFO: the queue manager
  // reuses a job id only after the completion record of its previous job is written. A job id
  // at or above DISPATCH_WINDOW has no entry: the job is taken and discarded (bad_job_id_o),
  // so it cannot block the FIFO head.
  assign cmd_ready_o = !cmd_is_job || !cmd_id_in_range || !ent_valid[alloc_idx];
  assign alloc = cmd_valid_i && cmd_is_job && cmd_id_in_range && !ent_valid[alloc_idx];
  assign bad_id_drop = cmd_valid_i && cmd_is_job && !cmd_id_in_range;
  assign abort_cmd = cmd_valid_i && !cmd_is_job;
  assign alloc_ctx_user = job_uses_ctx(
      cmd_i.job.desc.op,
      cmd_i.job.desc.flags.first,
      cmd_i.job.desc.flags.last,
      cmd_i.job.desc.flags.squeeze
  );
  assign alloc_ctx_rdonly = job_reads_ctx_only(cmd_i.job.desc.op);
  assign alloc_saves = job_saves_ctx(
      cmd_i.job.desc.op,
      cmd_i.job.desc.alg,
      cmd_i.job.desc.flags.first,
      cmd_i.job.desc.flags.last,
      cmd_i.job.desc.flags.squeeze,
      cmd_i.job.desc.flags.xof
  ) || alloc_keeps_mid;
  // A CHAIN job that keeps its midstate on the core counts as saving and restoring it for the
  // residency table (its key: slot, algorithm, OP_CHAIN, sqz clear).
  assign alloc_keeps_mid = job_keeps_mid(cmd_i.job.desc.op, cmd_i.job.desc.alg);
  assign alloc_restores = job_restores_ctx(
      cmd_i.job.desc.op, cmd_i.job.desc.flags.first, cmd_i.job.desc.flags.squeeze
  ) || alloc_keeps_mid;

  // Core job of the entering job; out_len 0 selects the algorithm's default length. Lane,
  // retry and residency are set when the job is issued.
  hce_core_job_t alloc_job;
  hce_tree_params_t alloc_tree_prm;
  assign alloc_tree_prm = hce_tree_params_t'(cmd_i.job.desc.params);
  assign alloc_pairs = job_pairs(
      cmd_i.job.desc.op, cmd_i.job.desc.alg
  ) || job_tree_small(
      cmd_i.job.desc.op, cmd_i.job.desc.alg, alloc_tree_prm.leaf_count
  );
  always_comb begin
    alloc_job = '0;
    alloc_job.job_id = cmd_i.job.job_id;
    alloc_job.op = cmd_i.job.desc.op;
    alloc_job.alg = cmd_i.job.desc.alg;
    alloc_job.flags = cmd_i.job.desc.flags;
    alloc_job.masked = cmd_i.job.desc.masked;
    alloc_job.ctx_slot = cmd_i.job.desc.ctx_slot;
    alloc_job.key_slot = cmd_i.job.desc.key_slot;
    alloc_job.src_addr = cmd_i.job.desc.src_addr[ADDR_W-1:0];
    alloc_job.src_len = cmd_i.job.desc.src_len;
    alloc_job.aux_addr = cmd_i.job.desc.aux_addr[ADDR_W-1:0];
    alloc_job.aux_len0 = cmd_i.job.desc.aux_len0;
    alloc_job.aux_len1 = cmd_i.job.desc.aux_len1;
    alloc_job.out_len = (cmd_i.job.desc.out_len == '0) ?
        LEN_W'(alg_digest_bytes(cmd_i.job.desc.alg)) : cmd_i.job.desc.out_len;
    // A TREE job writes its root: node_len bytes (out_len is 0 or node_len).
    if (cmd_i.job.desc.op == OP_TREE) begin
      alloc_job.out_len = LEN_W'(alloc_tree_prm.node_len);
    end
    alloc_job.params = cmd_i.job.desc.params;
  end

  // Abort hits: valid entries of a masked queue.
  logic [DISPATCH_WINDOW-1:0] abort_hit;
  always_comb begin
    for (int unsigned i = 0; i < DISPATCH_WINDOW; i++) begin
      abort_hit[i] = abort_cmd && ent_valid[i] && cmd_i.abort_mask[ent_queue_q[i]];
    end
  end

  // Relation rows of the entry being allocated.
  logic [DISPATCH_WINDOW-1:0] new_same_queue;
  logic [DISPATCH_WINDOW-1:0] new_same_ctx;
  always_comb begin
    for (int unsigned j = 0; j < DISPATCH_WINDOW; j++) begin
      new_same_queue[j] = ent_valid[j] && (ent_queue_q[j] == cmd_i.job.queue);
      // Two readers of one slot do not block each other.
      new_same_ctx[j]   = ent_valid[j] && ent_ctx_user_q[j] && alloc_ctx_user &&
          !(ent_ctx_rdonly_q[j] && alloc_ctx_rdonly) &&
          (ent_job_q[j].ctx_slot == cmd_i.job.desc.ctx_slot);
    end
  end

  always_comb begin
    older_d     = older_q;
    blk_queue_d = blk_queue_q;
    blk_ctx_d   = blk_ctx_q;
    if (alloc) begin
      for (int unsigned i = 0; i < DISPATCH_WINDOW; i++) begin
        older_d[i][alloc_idx]     = ent_valid[i];
        blk_queue_d[i][alloc_idx] = 1'b0;
        blk_ctx_d[i][alloc_idx]   = 1'b0;
      end
      older_d[alloc_idx]     = '0;
      blk_queue_d[alloc_idx] = new_same_queue;
      blk_ctx_d[alloc_idx]   = new_same_ctx;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Order: an entry may start when it waits, no older entry of its queue still waits (SQ start
  // order) and no older entry on its context is in the window at all (one job per context at a
  // time; the older job's context is written back before its STATUS word leaves the cluster).
  // The placement part of eligibility is the selection's.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned i = 0; i < DISPATCH_WINDOW; i++) begin
      ent_ord_ok_o[i] = ent_waiting[i] && !(|(blk_queue_q[i] & ent_waiting)) &&
          !(|(blk_ctx_q[i] & ent_valid));
    end
  end

  assign alloc_o = alloc;
  assign alloc_idx_o = alloc_idx;
  assign alloc_job_o = alloc_job;
  assign alloc_ord_ok_o = !(|(new_same_queue & ent_waiting)) && !(|new_same_ctx);
  assign alloc_pairs_o = alloc_pairs;
  assign alloc_restores_o = alloc_restores;
  assign alloc_vfy_o = VERIFY ? cmd_i.job.vfy : '0;
  assign ent_vfy_o = ent_vfy_q;
  assign alloc_key_o = '{
          slot: cmd_i.job.desc.ctx_slot,
          alg: cmd_i.job.desc.alg,
          op: cmd_i.job.desc.op,
          sqz: cmd_i.job.desc.flags.squeeze && !alloc_keeps_mid
      };
  assign ent_restores_o = ent_restores_q;
  always_comb begin
    for (int unsigned i = 0; i < DISPATCH_WINDOW; i++) begin
      ent_key_o[i] = '{
          slot: ent_job_q[i].ctx_slot,
          alg: ent_job_q[i].alg,
          op: ent_job_q[i].op,
          sqz: ent_job_q[i].flags.squeeze && !job_keeps_mid(ent_job_q[i].op, ent_job_q[i].alg)
      };
    end
  end
  assign ent_pairs_o = ent_pairs_q;
  assign older_o     = older_q;
  assign ent_job_o   = ent_job_q;

  // ---------------------------------------------------------------------------------------------
  // Status register: ST_ABORTED word of the lowest-numbered aborted entry
  // ---------------------------------------------------------------------------------------------
  logic sts_valid_q;
  logic [WinIdxW-1:0] sts_idx_q;
  logic [WinIdxW-1:0] sts_pick_idx;
  logic sts_accept;
  logic sts_load;

  logic sts_pick_retry;  // the picked entry's retry is pending (its retry event is owed)
  logic retry_fill;  // a retried entry is loaded into the issue register (retry event)

  always_comb begin
    sts_pick_idx   = '0;
    sts_pick_retry = 1'b0;
    for (int i = DISPATCH_WINDOW - 1; i >= 0; i--) begin
      if (ent_need_sts[i]) begin
        sts_pick_idx   = WinIdxW'(i);
        sts_pick_retry = ent_job_q[i].retry;
      end
    end
  end

  // Loading the ST_ABORTED word of an entry whose retry is pending also sends its retry event
  // (below). The event channel takes one event per cycle, so such a load waits while a retried
  // entry is loaded into the issue register; each retried entry is loaded once, so the wait
  // ends.
  assign sts_accept = sts_valid_q && sts_ready_i;
  assign sts_load   = (|ent_need_sts) && (!sts_valid_q || sts_accept) &&
      !(sts_pick_retry && retry_fill);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sts_valid_q <= 1'b0;
    end else if (sts_load || sts_accept) begin
      sts_valid_q <= sts_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sts_load) sts_idx_q <= sts_pick_idx;
  end

  always_comb begin
    sts_o        = '0;
    sts_o.kind   = OUT_STATUS;
    sts_o.job_id = JOB_ID_W'(sts_idx_q);
    sts_o.status = ST_ABORTED;
  end
  assign sts_valid_o = sts_valid_q;

  // ---------------------------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------------------------
  logic [DISPATCH_WINDOW-1:0] done_hit;
  logic                       done_retry;
  logic                       done_ok;
  logic [DISPATCH_WINDOW-1:0] ent_alloc_now;
  logic [DISPATCH_WINDOW-1:0] ent_fill_now;  // taken into the issue register (or bypass)
  logic [DISPATCH_WINDOW-1:0] ent_sts_now;
  logic [DISPATCH_WINDOW-1:0] ent_abort_fire;

  assign done_retry = (done_i.status == ST_RETRY);
  assign done_ok    = (done_i.status == ST_OK);

  always_comb begin
    for (int unsigned i = 0; i < DISPATCH_WINDOW; i++) begin
      done_hit[i]       = done_valid_i && (done_i.job_id == JOB_ID_W'(i));
      ent_alloc_now[i]  = alloc && (alloc_idx == WinIdxW'(i));
      // A running job's abort is sent once, unless the job ends in this very cycle.
      ent_abort_fire[i] = ent_running[i] && ent_abort_q[i] && !done_hit[i];
    end
  end

  // Fill and status-load terms, in a block apart from the STATUS-word terms above: the
  // selection's fill depends on residency hits that depend on done_hit, and one block would
  // be a false combinational loop to the simulator.
  always_comb begin
    for (int unsigned i = 0; i < DISPATCH_WINDOW; i++) begin
      ent_fill_now[i] = fill_ent_i[i] || (fill_bypass_i && ent_alloc_now[i]);
      ent_sts_now[i]  = sts_load && (sts_pick_idx == WinIdxW'(i));
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < DISPATCH_WINDOW; i++) begin
      ent_state_d[i] = ent_state_q[i];
      unique case (ent_state_q[i])
        ENT_FREE: begin
          if (ent_alloc_now[i]) ent_state_d[i] = fill_bypass_i ? ENT_ISSUE : ENT_WAIT;
        end
        ENT_WAIT: begin
          if (fill_ent_i[i]) ent_state_d[i] = ENT_ISSUE;
          else if (abort_hit[i]) ent_state_d[i] = ENT_ABORT;
        end
        ENT_ISSUE: if (accept_ent_i[i]) ent_state_d[i] = ENT_RUN;
        ENT_RUN: begin
          // ST_RETRY: the job runs again, unless its queue was aborted since it entered (the
          // lane abort, sent or pending, came too late to change the word) or is aborted now;
          // then it ends ST_ABORTED from here. ent_abort_q alone is not enough: it clears when
          // the pulse is sent, which may be long before the ST_RETRY word passes.
          if (done_hit[i] && done_retry) begin
            ent_state_d[i] = (ent_aborted_q[i] || abort_hit[i]) ? ENT_ABORT : ENT_WAIT;
          end else if (done_hit[i]) begin
            ent_state_d[i] = ENT_FREE;
          end
        end
        ENT_ABORT: if (ent_sts_now[i]) ent_state_d[i] = ENT_STATUS;
        ENT_STATUS: if (done_hit[i]) ent_state_d[i] = ENT_FREE;
        default: ent_state_d[i] = ENT_FREE;
      endcase
    end
  end

  // An abort that meets a job leaving for a core (taken now, or in the issue register) or
  // running is held in the entry and sent once the core has taken the job.
  always_comb begin
    for (int unsigned i = 0; i < DISPATCH_WINDOW; i++) begin
      ent_abort_d[i] = ent_abort_q[i];
      if (ent_alloc_now[i] || ent_abort_fire[i] || (done_hit[i] && ent_running[i])) begin
        ent_abort_d[i] = 1'b0;
      end else if (abort_hit[i] && (fill_ent_i[i] || ent_issue[i] || ent_running[i])) begin
        ent_abort_d[i] = 1'b1;
      end
    end
  end

  // The sticky aborted bit: set by an abort hit in any state, cleared only when the entry is
  // allocated to a new job (an abort hit needs a valid entry, an allocation a free one).
  always_comb begin
    for (int unsigned i = 0; i < DISPATCH_WINDOW; i++) begin
      ent_aborted_d[i] = ent_alloc_now[i] ? 1'b0 : (ent_aborted_q[i] || abort_hit[i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < DISPATCH_WINDOW; i++) ent_state_q[i] <= ENT_FREE;
      ent_abort_q   <= '0;
      ent_aborted_q <= '0;
      older_q       <= '0;
      blk_queue_q   <= '0;
      blk_ctx_q     <= '0;
    end else begin
      for (int unsigned i = 0; i < DISPATCH_WINDOW; i++) ent_state_q[i] <= ent_state_d[i];
      ent_abort_q   <= ent_abort_d;
      ent_aborted_q <= ent_aborted_d;
      if (alloc) begin
        older_q     <= older_d;
        blk_queue_q <= blk_queue_d;
        blk_ctx_q   <= blk_ctx_d;
      end
    end
  end

  // Entry payload: written when the job enters; the retry bit and the parity lane when its
  // first attempt ends ST_RETRY; core and lane when the job is issued.
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < DISPATCH_WINDOW; i++) begin
      if (ent_alloc_now[i]) begin
        ent_job_q[i]        <= alloc_job;
        ent_ctx_user_q[i]   <= alloc_ctx_user;
        ent_ctx_rdonly_q[i] <= alloc_ctx_rdonly;
        ent_saves_q[i]      <= alloc_saves;
        ent_pairs_q[i]      <= alloc_pairs;
        ent_restores_q[i]   <= alloc_restores;
        ent_queue_q[i]      <= cmd_i.job.queue;
      end else if (done_hit[i] && ent_running[i] && done_retry) begin
        ent_job_q[i].retry <= 1'b1;
        ent_par_lane_q[i]  <= done_i.detail[DET_PAR_LANE_LSB+:ParLaneW];
        ent_par_mid_q[i]   <= done_i.detail[DET_PAR_MID_BIT];
      end
      if (ent_fill_now[i]) begin
        ent_core_q[i] <= fill_core_i;
        ent_lane_q[i] <= fill_lane_i;
      end
    end
  end

  // Recomputation payload (VERIFY): the stamp when the job enters, the copy's lane with the
  // primary's when the job is issued.
  if (VERIFY) begin : gen_vfy_ent
    always_ff @(posedge clk_i) begin
      for (int unsigned i = 0; i < DISPATCH_WINDOW; i++) begin
        if (ent_alloc_now[i]) begin
          ent_vfy_q[i] <= cmd_i.job.vfy;
        end
        if (ent_fill_now[i]) begin
          ent_cpy_core_q[i] <= fill_cpy_core_i;
          ent_cpy_lane_q[i] <= fill_cpy_lane_i;
        end
      end
    end
  end else begin : gen_no_vfy_ent
    logic unused_vfy;
    assign unused_vfy = ^{cmd_i.job.vfy, fill_cpy_core_i, fill_cpy_lane_i};
    always_comb begin
      for (int unsigned i = 0; i < DISPATCH_WINDOW; i++) begin
        ent_vfy_q[i]      = '0;
        ent_cpy_core_q[i] = '0;
        ent_cpy_lane_q[i] = '0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Ends: lane release, residency record; lane abort pulses
  // ---------------------------------------------------------------------------------------------
  logic [      NUM_CORES-1:0][LANES-1:0] abort_d;
  logic [      NUM_CORES-1:0][LANES-1:0] abort_q;
  logic [DISPATCH_WINDOW-1:0]            rec_hit;
  logic [DISPATCH_WINDOW-1:0]            run_done;

  always_comb begin
    release_o = '0;
    rec_set_o = '0;
    abort_d   = '0;
    for (int unsigned i = 0; i < DISPATCH_WINDOW; i++) begin
      run_done[i] = done_hit[i] && ent_running[i];
      // A verified job starts from the store on both runs and leaves no residency record.
      rec_hit[i]  = run_done[i] && done_ok && ent_saves_q[i] && !ent_vfy[i];
      if (run_done[i]) release_o[ent_core_q[i]][ent_lane_q[i]] = 1'b1;
      if (rec_hit[i]) rec_set_o[ent_core_q[i]][ent_lane_q[i]] = 1'b1;
      if (ent_abort_fire[i]) abort_d[ent_core_q[i]][ent_lane_q[i]] = 1'b1;
      if (run_done[i] && ent_vfy[i]) release_o[ent_cpy_core_q[i]][ent_cpy_lane_q[i]] = 1'b1;
      if (ent_abort_fire[i] && ent_vfy[i]) abort_d[ent_cpy_core_q[i]][ent_cpy_lane_q[i]] = 1'b1;
    end
  end

  // Residency record of the job that ended (at most one STATUS word per cycle).
  always_comb begin
    rec_set_key_o  = '0;
    rec_set_wide_o = 1'b0;
    for (int unsigned i = 0; i < DISPATCH_WINDOW; i++) begin
      if (rec_hit[i]) begin
        rec_set_wide_o = !ent_pairs_q[i];
        rec_set_key_o.slot = ent_job_q[i].ctx_slot;
        rec_set_key_o.alg = ent_job_q[i].alg;
        rec_set_key_o.op = ent_job_q[i].op;
        rec_set_key_o.sqz = (ent_job_q[i].flags.squeeze || ent_job_q[i].flags.last) &&
            !job_keeps_mid(ent_job_q[i].op, ent_job_q[i].alg);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q <= '0;
    end else begin
      abort_q <= abort_d;
    end
  end

  assign abort_o = abort_q;

  // ---------------------------------------------------------------------------------------------
  // Retry event: the first cycle a retried job is offered to a core (it is loaded into the
  // issue register in the cycle before), or, for a retried job aborted before its retry was
  // issued, the first cycle its ST_ABORTED word is in the status register (the cluster sends no
  // event for ST_RETRY, so the first attempt's upset is counted either way). The status load
  // waits while a retry fill takes the channel, so at most one source pulses per cycle. Core
  // and bank lane are those of the first attempt.
  // ---------------------------------------------------------------------------------------------
  logic                        retry_sts;  // ST_ABORTED word of a job whose retry is pending
  logic                        retry_evt_valid_q;
  logic         [CoreIdxW-1:0] retry_core;
  logic                        retry_mid;  // the first attempt's error was in the midstate
  logic         [ParLaneW-1:0] retry_lane;
  hce_ras_evt_t                retry_evt_d;
  hce_ras_evt_t                retry_evt_q;

  assign retry_sts = sts_load && sts_pick_retry;

  // The entry of the event: the retried entry being filled, or the retried entry whose
  // ST_ABORTED word is loaded; the two exclude each other (the load waits), so the select is
  // one-hot. ent_core_q of such an ABORT entry is still that of its first attempt (it was not
  // filled again).
  logic [DISPATCH_WINDOW-1:0] retry_sel;
  // retry_fill gates the status load, which selects the event entry: kept in its own block.
  always_comb begin
    retry_fill = 1'b0;
    for (int unsigned i = 0; i < DISPATCH_WINDOW; i++) begin
      retry_fill = retry_fill | (fill_ent_i[i] && ent_job_q[i].retry);
    end
  end

  always_comb begin
    retry_core = '0;
    retry_lane = '0;
    retry_mid  = 1'b0;
    for (int unsigned i = 0; i < DISPATCH_WINDOW; i++) begin
      retry_sel[i] = (fill_ent_i[i] || ent_sts_now[i]) && ent_job_q[i].retry;
      retry_core   = retry_core | (ent_core_q[i] & {CoreIdxW{retry_sel[i]}});
      retry_lane   = retry_lane | (ent_par_lane_q[i] & {ParLaneW{retry_sel[i]}});
      retry_mid    = retry_mid | (ent_par_mid_q[i] && retry_sel[i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_evt_valid_q <= 1'b0;
    end else begin
      retry_evt_valid_q <= retry_fill || retry_sts;
    end
  end

  always_comb begin
    retry_evt_d            = '0;
    retry_evt_d.ram        = retry_mid ? RAM_MIDSTATE : RAM_STATE_BANK;
    retry_evt_d.core       = CORE_ID_W'(retry_core);
    retry_evt_d.evt.corr   = 1'b1;
    retry_evt_d.evt.uncorr = 1'b0;
    retry_evt_d.evt.addr   = 16'(retry_lane);
  end

  always_ff @(posedge clk_i) begin
    if (retry_fill || retry_sts) retry_evt_q <= retry_evt_d;
  end

  assign retry_evt_valid_o = retry_evt_valid_q;
  assign retry_evt_o       = retry_evt_q;

  // ---------------------------------------------------------------------------------------------
  // Window occupancy and event pulses
  // ---------------------------------------------------------------------------------------------
  logic [WinCntW-1:0] win_count_q;
  logic               ent_freed;
  logic               bad_job_id_q;

  // Only a RUN or STATUS entry is freed by a STATUS word (the entry-state update above), and
  // ST_RETRY keeps a RUN entry; a STATUS word for any other entry changes neither the entry nor
  // the count.
  assign ent_freed = |(done_hit & ent_endable) && !(|(run_done) && done_retry);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_count_q <= '0;
    end else if (alloc != ent_freed) begin
      win_count_q <= alloc ? (win_count_q + 1'b1) : (win_count_q - 1'b1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bad_job_id_q <= 1'b0;
    end else if (bad_id_drop) begin
      bad_job_id_q <= 1'b1;
    end
  end

  assign ent_valid_o   = ent_valid;
  assign ent_running_o = ent_running;
  assign win_count_o   = win_count_q;
  assign job_taken_o   = alloc;
  assign job_aborted_o = sts_accept;
  assign bad_job_id_o  = bad_job_id_q;

endmodule
