// hce_dispatcher: engine job window and core assignment (eclk).
// Function : takes engine commands from the job FIFO. A job enters the window entry of its
//            job id with out_len resolved (0 selects the algorithm's default length). An
//            entry may start when no older entry of its queue is still waiting (jobs of a
//            queue start in SQ order) and no older entry on the same context is in the window
//            (jobs on one context run in order, one at a time; one-shot jobs use no context).
//            The oldest such entry goes to the lowest-numbered free core, lane 0. An abort
//            command ends the waiting jobs of the masked queues with an ST_ABORTED status word
//            sent by the dispatcher and pulses the cluster's abort_i for the running ones. An
//            entry is freed when its job's STATUS word leaves the output arbiter. A job whose id
//            is not below DISPATCH_WINDOW is taken and discarded and sets bad_job_id_o.
// Latency  : a job that can start at once (nothing in the window eligible, a core free) is
//            offered to the core in the cycle after it leaves the job FIFO (bypass into the
//            issue register); otherwise after its window write and selection, from two cycles.
// Handshake: cmd_*, job_* (one valid per core, shared payload) and sts_* are valid/ready;
//            done_* is a pulse per STATUS word; abort_o is a one-cycle pulse per lane.
// The job table lives in flops (at most 16 entries); the ordering relations between entries
// are kept as bit matrices written when a job enters, so selection is a few AND-OR levels.
module hce_dispatcher
  import hce_pkg::*;
  import hce_disp_pkg::*;
#(
    parameter  int unsigned NUM_CORES       = 4,
    parameter  int unsigned NUM_QUEUES      = 8,
    parameter  int unsigned DISPATCH_WINDOW = 16,
    localparam int unsigned WinIdxW         = $clog2(DISPATCH_WINDOW),
    localparam int unsigned WinCntW         = $clog2(DISPATCH_WINDOW + 1)
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // Engine commands from the job FIFO
    input  logic                                           cmd_valid_i,
    output logic                                           cmd_ready_o,
    input  hce_eng_cmd_t                                   cmd_i,
    // Core jobs to the clusters: one valid per core, one shared payload
    output logic          [      NUM_CORES-1:0]            job_valid_o,
    input  logic          [      NUM_CORES-1:0]            job_ready_i,
    output hce_core_job_t                                  job_o,
    // Cluster lane state and lane abort
    input  logic          [      NUM_CORES-1:0][LANES-1:0] lane_busy_i,
    output logic          [      NUM_CORES-1:0][LANES-1:0] abort_o,
    // ST_ABORTED status words of jobs that never ran, to the output arbiter
    output logic                                           sts_valid_o,
    input  logic                                           sts_ready_i,
    output hce_out_word_t                                  sts_o,
    // STATUS words that left the output arbiter: frees the job's entry
    input  logic                                           done_valid_i,
    input  logic          [       JOB_ID_W-1:0]            done_job_id_i,
    // State for the engine registers
    output logic                                           idle_o,
    output logic                                           issue_pending_o,
    output logic          [        WinCntW-1:0]            win_count_o,
    output logic          [DISPATCH_WINDOW-1:0]            win_valid_o,
    output logic          [DISPATCH_WINDOW-1:0]            win_running_o,
    output logic          [      NUM_CORES-1:0][LANES-1:0] lane_assigned_o,
    output logic                                           job_taken_o,
    output logic                                           job_aborted_o,
    output logic                                           bad_job_id_o
);

  // ---------------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------------
  if (NUM_CORES < 1 || NUM_CORES > MAX_CORES) begin : gen_err_cores
    $error("hce_dispatcher: NUM_CORES must be 1..4");
  end
  if (NUM_QUEUES < 1 || NUM_QUEUES > MAX_QUEUES) begin : gen_err_queues
    $error("hce_dispatcher: NUM_QUEUES must be 1..8");
  end
  if (DISPATCH_WINDOW < 4 || DISPATCH_WINDOW > MAX_WINDOW) begin : gen_err_window
    $error("hce_dispatcher: DISPATCH_WINDOW must be 4..16");
  end

  localparam int unsigned CoreJobW = $bits(hce_core_job_t);
  localparam int unsigned CoreIdxW = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1;

  // ---------------------------------------------------------------------------------------------
  // Job table
  // ---------------------------------------------------------------------------------------------
  hce_ent_state_e ent_state_q[DISPATCH_WINDOW];
  hce_ent_state_e ent_state_d[DISPATCH_WINDOW];
  logic [DISPATCH_WINDOW-1:0] ent_abort_q;  // abort the job once it runs
  logic [DISPATCH_WINDOW-1:0] ent_abort_d;
  hce_core_job_t ent_job_q[DISPATCH_WINDOW];
  logic [DISPATCH_WINDOW-1:0] ent_ctx_user_q;
  logic [QID_W-1:0] ent_queue_q[DISPATCH_WINDOW];
  logic [CoreIdxW-1:0] ent_core_q[DISPATCH_WINDOW];
  logic [LANE_ID_W-1:0] ent_lane_q[DISPATCH_WINDOW];

  // Ordering relations, row i against column j:
  //   older_q[i][j]     entry i arrived before entry j
  //   blk_queue_q[i][j] entry j is older than i and of the same queue
  //   blk_ctx_q[i][j]   entry j is older than i and uses the same context as i
  // A row is written when its entry is allocated; the column of that entry is cleared in every
  // other row at the same time, since the new job is younger than all of them.
  logic [DISPATCH_WINDOW-1:0][DISPATCH_WINDOW-1:0] older_q;
  logic [DISPATCH_WINDOW-1:0][DISPATCH_WINDOW-1:0] older_d;
  logic [DISPATCH_WINDOW-1:0][DISPATCH_WINDOW-1:0] blk_queue_q;
  logic [DISPATCH_WINDOW-1:0][DISPATCH_WINDOW-1:0] blk_queue_d;
  logic [DISPATCH_WINDOW-1:0][DISPATCH_WINDOW-1:0] blk_ctx_q;
  logic [DISPATCH_WINDOW-1:0][DISPATCH_WINDOW-1:0] blk_ctx_d;

  logic [DISPATCH_WINDOW-1:0] ent_valid;
  logic [DISPATCH_WINDOW-1:0] ent_waiting;
  logic [DISPATCH_WINDOW-1:0] ent_running;
  logic [DISPATCH_WINDOW-1:0] ent_need_sts;
  logic [DISPATCH_WINDOW-1:0] ent_endable;  // its STATUS word may pass: RUN or STATUS

  always_comb begin
    for (int unsigned i = 0; i < DISPATCH_WINDOW; i++) begin
      ent_valid[i]    = (ent_state_q[i] != ENT_FREE);
      ent_waiting[i]  = (ent_state_q[i] == ENT_WAIT);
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
  // A job uses its context slot unless it is a one-shot job (first and last part, no squeeze);
  // CHAIN and TREE read their cached midstate from the slot.
  assign alloc_ctx_user = (cmd_i.job.desc.op == OP_CHAIN) || (cmd_i.job.desc.op == OP_TREE) ||
      cmd_i.job.desc.flags.squeeze || !(cmd_i.job.desc.flags.first && cmd_i.job.desc.flags.last);

  // Core job of the entering job; out_len 0 selects the algorithm's default length.
  hce_core_job_t alloc_job;
  always_comb begin
    alloc_job = '0;
    alloc_job.job_id = cmd_i.job.job_id;
    alloc_job.op = cmd_i.job.desc.op;
    alloc_job.alg = cmd_i.job.desc.alg;
    alloc_job.flags = cmd_i.job.desc.flags;
    alloc_job.ctx_slot = cmd_i.job.desc.ctx_slot;
    alloc_job.key_slot = cmd_i.job.desc.key_slot;
    alloc_job.src_addr = cmd_i.job.desc.src_addr[ADDR_W-1:0];
    alloc_job.src_len = cmd_i.job.desc.src_len;
    alloc_job.aux_addr = cmd_i.job.desc.aux_addr[ADDR_W-1:0];
    alloc_job.aux_len0 = cmd_i.job.desc.aux_len0;
    alloc_job.aux_len1 = cmd_i.job.desc.aux_len1;
    alloc_job.out_len = (cmd_i.job.desc.out_len == '0) ?
        LEN_W'(alg_digest_bytes(cmd_i.job.desc.alg)) : cmd_i.job.desc.out_len;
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
      new_same_ctx[j]   = ent_valid[j] && ent_ctx_user_q[j] && alloc_ctx_user &&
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
  // Selection: oldest eligible entry, lowest-numbered free core
  // ---------------------------------------------------------------------------------------------
  logic [DISPATCH_WINDOW-1:0] ent_eligible;
  logic [DISPATCH_WINDOW-1:0] ent_oldest;

  always_comb begin
    for (int unsigned i = 0; i < DISPATCH_WINDOW; i++) begin
      ent_eligible[i] = ent_waiting[i] && !(|(blk_queue_q[i] & ent_waiting)) &&
          !(|(blk_ctx_q[i] & ent_valid));
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < DISPATCH_WINDOW; i++) begin
      ent_oldest[i] = ent_eligible[i];
      for (int unsigned j = 0; j < DISPATCH_WINDOW; j++) begin
        if (ent_eligible[j] && older_q[j][i]) ent_oldest[i] = 1'b0;
      end
    end
  end

  // A core is free for a lane-0 job when both its lanes are idle: every job type may take
  // lane 0 then. The dispatcher's own assignment covers the cycles before lane_busy_i rises.
  logic [NUM_CORES-1:0][LANES-1:0] lane_assigned_q;
  logic [NUM_CORES-1:0][LANES-1:0] lane_assigned_d;
  logic [NUM_CORES-1:0]            core_free;
  logic [ CoreIdxW-1:0]            core_sel;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      core_free[c] = !(|lane_assigned_q[c]) && !(|lane_busy_i[c]);
    end
  end

  always_comb begin
    core_sel = '0;
    for (int c = NUM_CORES - 1; c >= 0; c--) begin
      if (core_free[c]) core_sel = CoreIdxW'(c);
    end
  end

  // One-hot AND-OR mux of the selected entry's job and its index.
  logic          [CoreJobW-1:0] sel_job_bits;
  logic          [ WinIdxW-1:0] sel_idx;
  hce_core_job_t                sel_job;

  always_comb begin
    sel_job_bits = '0;
    sel_idx      = '0;
    for (int unsigned i = 0; i < DISPATCH_WINDOW; i++) begin
      sel_job_bits = sel_job_bits | (ent_job_q[i] & {CoreJobW{ent_oldest[i]}});
      sel_idx      = sel_idx | (WinIdxW'(i) & {WinIdxW{ent_oldest[i]}});
    end
    sel_job      = hce_core_job_t'(sel_job_bits);
    sel_job.lane = '0;
  end

  // ---------------------------------------------------------------------------------------------
  // Issue register: one job offered to one core
  // ---------------------------------------------------------------------------------------------
  logic                         iss_valid_q;
  logic          [CoreIdxW-1:0] iss_core_q;
  logic          [ WinIdxW-1:0] iss_idx_q;
  hce_core_job_t                iss_job_q;
  logic                         iss_accept;
  logic                         iss_load;

  logic                         iss_free;
  logic                         new_eligible;
  logic                         iss_bypass;
  logic                         iss_fill;
  hce_core_job_t                byp_job;

  assign iss_accept   = iss_valid_q && job_ready_i[iss_core_q];
  assign iss_free     = !iss_valid_q || iss_accept;
  assign iss_load     = (|ent_oldest) && (|core_free) && iss_free;

  // Bypass: an entering job that would be eligible at once, while no entry in the window is
  // eligible, goes straight into the issue register (the oldest-first order is kept: nothing
  // older can start). Its entry is allocated in the same cycle, in state ISSUE.
  assign new_eligible = !(|(new_same_queue & ent_waiting)) && !(|new_same_ctx);
  assign iss_bypass   = alloc && new_eligible && !(|ent_eligible) && (|core_free) && iss_free;
  assign iss_fill     = iss_load || iss_bypass;

  always_comb begin
    byp_job      = alloc_job;
    byp_job.lane = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iss_valid_q <= 1'b0;
    end else if (iss_fill || iss_accept) begin
      iss_valid_q <= iss_fill;
    end
  end

  always_ff @(posedge clk_i) begin
    if (iss_fill) begin
      iss_core_q <= core_sel;
      iss_idx_q  <= iss_bypass ? alloc_idx : sel_idx;
      iss_job_q  <= iss_bypass ? byp_job : sel_job;
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      job_valid_o[c] = iss_valid_q && (iss_core_q == CoreIdxW'(c));
    end
  end
  assign job_o = iss_job_q;

  // ---------------------------------------------------------------------------------------------
  // Status register: ST_ABORTED word of the lowest-numbered aborted entry
  // ---------------------------------------------------------------------------------------------
  logic               sts_valid_q;
  logic [WinIdxW-1:0] sts_idx_q;
  logic [WinIdxW-1:0] sts_pick_idx;
  logic               sts_accept;
  logic               sts_load;

  always_comb begin
    sts_pick_idx = '0;
    for (int i = DISPATCH_WINDOW - 1; i >= 0; i--) begin
      if (ent_need_sts[i]) sts_pick_idx = WinIdxW'(i);
    end
  end

  assign sts_accept = sts_valid_q && sts_ready_i;
  assign sts_load   = (|ent_need_sts) && (!sts_valid_q || sts_accept);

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
  logic [DISPATCH_WINDOW-1:0] ent_issue_now;
  logic [DISPATCH_WINDOW-1:0] ent_accept_now;
  logic [DISPATCH_WINDOW-1:0] ent_sts_now;
  logic [DISPATCH_WINDOW-1:0] ent_abort_fire;

  always_comb begin
    for (int unsigned i = 0; i < DISPATCH_WINDOW; i++) begin
      done_hit[i]       = done_valid_i && (done_job_id_i == JOB_ID_W'(i));
      ent_issue_now[i]  = iss_load && ent_oldest[i];
      ent_accept_now[i] = iss_accept && (iss_idx_q == WinIdxW'(i));
      ent_sts_now[i]    = sts_load && (sts_pick_idx == WinIdxW'(i));
      // A running job's abort is sent once, unless the job ends in this very cycle.
      ent_abort_fire[i] = ent_running[i] && ent_abort_q[i] && !done_hit[i];
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < DISPATCH_WINDOW; i++) begin
      ent_state_d[i] = ent_state_q[i];
      unique case (ent_state_q[i])
        ENT_FREE: begin
          if (alloc && (alloc_idx == WinIdxW'(i))) begin
            ent_state_d[i] = iss_bypass ? ENT_ISSUE : ENT_WAIT;
          end
        end
        ENT_WAIT: begin
          if (ent_issue_now[i]) ent_state_d[i] = ENT_ISSUE;
          else if (abort_hit[i]) ent_state_d[i] = ENT_ABORT;
        end
        ENT_ISSUE: if (ent_accept_now[i]) ent_state_d[i] = ENT_RUN;
        ENT_RUN: if (done_hit[i]) ent_state_d[i] = ENT_FREE;
        ENT_ABORT: if (ent_sts_now[i]) ent_state_d[i] = ENT_STATUS;
        ENT_STATUS: if (done_hit[i]) ent_state_d[i] = ENT_FREE;
        default: ent_state_d[i] = ENT_FREE;
      endcase
    end
  end

  // An abort that meets a job leaving for a core (selected now, or in the issue register) or
  // running is held in the entry and sent once the core has taken the job.
  always_comb begin
    for (int unsigned i = 0; i < DISPATCH_WINDOW; i++) begin
      ent_abort_d[i] = ent_abort_q[i];
      if (alloc && (alloc_idx == WinIdxW'(i))) begin
        ent_abort_d[i] = 1'b0;
      end else if (ent_abort_fire[i]) begin
        ent_abort_d[i] = 1'b0;
      end else if (abort_hit[i] && (ent_issue_now[i] || (ent_state_q[i] == ENT_ISSUE) ||
                                    ent_running[i])) begin
        ent_abort_d[i] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < DISPATCH_WINDOW; i++) ent_state_q[i] <= ENT_FREE;
      ent_abort_q <= '0;
      older_q     <= '0;
      blk_queue_q <= '0;
      blk_ctx_q   <= '0;
    end else begin
      for (int unsigned i = 0; i < DISPATCH_WINDOW; i++) ent_state_q[i] <= ent_state_d[i];
      ent_abort_q <= ent_abort_d;
      if (alloc) begin
        older_q     <= older_d;
        blk_queue_q <= blk_queue_d;
        blk_ctx_q   <= blk_ctx_d;
      end
    end
  end

  // Entry payload: written when the job enters; core and lane when the job is issued.
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < DISPATCH_WINDOW; i++) begin
      if (alloc && (alloc_idx == WinIdxW'(i))) begin
        ent_job_q[i]      <= alloc_job;
        ent_ctx_user_q[i] <= alloc_ctx_user;
        ent_queue_q[i]    <= cmd_i.job.queue;
      end
      if (ent_issue_now[i] || (iss_bypass && (alloc_idx == WinIdxW'(i)))) begin
        ent_core_q[i] <= core_sel;
        ent_lane_q[i] <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Lane assignment and lane abort
  // ---------------------------------------------------------------------------------------------
  logic [NUM_CORES-1:0][LANES-1:0] abort_d;
  logic [NUM_CORES-1:0][LANES-1:0] abort_q;

  always_comb begin
    lane_assigned_d = lane_assigned_q;
    for (int unsigned i = 0; i < DISPATCH_WINDOW; i++) begin
      if (done_hit[i] && ent_running[i]) begin
        lane_assigned_d[ent_core_q[i]][ent_lane_q[i]] = 1'b0;
      end
    end
    // The chosen core is free, so it is never the core of the job that ends in this cycle.
    if (iss_fill) lane_assigned_d[core_sel][0] = 1'b1;
  end

  always_comb begin
    abort_d = '0;
    for (int unsigned i = 0; i < DISPATCH_WINDOW; i++) begin
      if (ent_abort_fire[i]) abort_d[ent_core_q[i]][ent_lane_q[i]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_assigned_q <= '0;
      abort_q         <= '0;
    end else begin
      lane_assigned_q <= lane_assigned_d;
      abort_q         <= abort_d;
    end
  end

  assign abort_o = abort_q;

  // ---------------------------------------------------------------------------------------------
  // Window occupancy and event pulses
  // ---------------------------------------------------------------------------------------------
  logic [WinCntW-1:0] win_count_q;
  logic               ent_freed;
  logic               bad_job_id_q;

  // Only a RUN or STATUS entry is freed by a STATUS word (the entry-state update above); a
  // STATUS word for any other entry changes neither the entry nor the count.
  assign ent_freed = |(done_hit & ent_endable);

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

  assign idle_o          = !(|ent_valid);
  assign issue_pending_o = iss_valid_q;
  assign win_count_o     = win_count_q;
  assign win_valid_o     = ent_valid;
  assign win_running_o   = ent_running;
  assign lane_assigned_o = lane_assigned_q;
  assign job_taken_o     = alloc;
  assign job_aborted_o   = sts_accept;
  assign bad_job_id_o    = bad_job_id_q;

endmodule
