// hce_disp_chk: engine front-end checker (concurrent SVA), bound into hce_eng_top.
// Function : job FIFO head ids below DISPATCH_WINDOW; each STATUS word reported by the output
//            arbiter names an entry that may end, ST_RETRY only a running one; window count; core
//            job offer one-hot and held. A shadow of the lanes (set at each new offer, cleared by
//            the job's STATUS word) must equal the dispatcher's lane assignment; placement of
//            each new offer against the lane state of the decision cycle; retry events exactly
//            with retried offers and with ST_ABORTED words of jobs whose retry never ran, naming
//            the first attempt's core and bank lane; residency hits only on a lane whose shadow
//            record holds the job's slot and while the slot is valid in the context store; lane
//            aborts only on assigned lanes; no RAS event lost. VERIFY: a copy's offer follows
//            its primary's take, for the same job, on another core, its take at least VFY_LAG
//            cycles after the primary's, each run naming the other's stream as its peer; the
//            shadow then holds both lanes of the job (the copy's lane is assigned from the
//            decision on, so the shadow is a subset of the assignment) and the placement and
//            retry-event properties apply to the primary's offer.
// Latency  : properties sampled at the rising edge of clk_i; disabled in reset.
// Handshake: observes only.
module hce_disp_chk
  import hce_pkg::*;
  import hce_disp_pkg::*;
#(
    parameter int unsigned NUM_CORES = 4,
    parameter int unsigned DISPATCH_WINDOW = 16,
    parameter int unsigned NUM_CONTEXTS = 64,
    parameter int unsigned TREE_JOBS = 1,  // tree contexts per core (1 or 2)
    parameter bit VERIFY = 0,
    localparam int unsigned WinCntW = $clog2(DISPATCH_WINDOW + 1),
    localparam int unsigned CoreIdxW = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1
) (
    input logic clk_i,  // eclk
    input logic rst_ni,  // reset, active low
    // Job FIFO head
    input logic cmd_valid_i,  // command offered
    input logic cmd_is_job_i,  // the command is a job
    input logic [JOB_ID_W-1:0] cmd_job_id_i,  // its job id
    // STATUS words that passed the output arbiter
    input logic done_valid_i,  // STATUS word passed
    input hce_done_t done_i,  // id, status, detail
    // Window state
    input logic [DISPATCH_WINDOW-1:0] win_valid_i,  // entry holds a job
    input logic [DISPATCH_WINDOW-1:0] win_endable_i,  // entry RUN or STATUS
    input logic [DISPATCH_WINDOW-1:0] win_running_i,  // entry RUN
    input logic [WinCntW-1:0] win_count_i,  // entries counted
    // Core job offer
    input logic [NUM_CORES-1:0] job_valid_i,  // offer per core
    input logic [NUM_CORES-1:0] job_ready_i,  // taken per core
    input hce_core_job_t job_i,  // shared payload
    // Lane state, assignment and lane abort
    input logic [NUM_CORES-1:0][LANES-1:0] lane_busy_i,  // cluster lane busy
    input logic [NUM_CORES-1:0][LANES-1:0] lane_assigned_i,  // dispatcher lanes
    input logic pair_hold_i,  // pairs withheld
    input logic [NUM_CORES-1:0][LANES-1:0] abort_i,  // lane abort pulses
    // Retry events and context invalidations
    input logic retry_evt_valid_i,  // retry event
    input hce_ras_evt_t retry_evt_i,  // its payload
    input logic ctx_inval_valid_i,  // slot invalidated
    input logic [CTX_SLOT_W-1:0] ctx_inval_slot_i,  // its slot
    input logic [NUM_CONTEXTS-1:0] ctx_slot_valid_i,  // context-store slot valid bits
    // Dispatcher status register (ST_ABORTED words of jobs that did not run)
    input logic sts_valid_i,  // word offered to the output arbiter
    input logic sts_ready_i,  // word taken
    input logic [JOB_ID_W-1:0] sts_job_id_i,  // its job id
    // RAS event collector
    input logic [4*hce_pkg::MAX_CORES+4:0] ras_drop_i  // event lost, per source
);

  localparam int unsigned NumTgt = NUM_CORES * LANES;
  localparam int unsigned TgtW = $clog2(NumTgt);

  // What the residency shadow needs of each job.
  typedef struct packed {
    hce_op_e    op;
    hce_alg_e   alg;
    hce_flags_t flags;
    logic [7:0] ctx_slot;
  } job_info_t;

  a_job_id_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cmd_valid_i && cmd_is_job_i |-> 32'(cmd_job_id_i) < DISPATCH_WINDOW)
  else $error("hce_disp_chk: job id %0d not below DISPATCH_WINDOW", cmd_job_id_i);

  // Window state widened to every job id, so that any id indexes it.
  logic [MAX_WINDOW-1:0] endable_all;
  logic [MAX_WINDOW-1:0] running_all;
  assign endable_all = MAX_WINDOW'(win_endable_i);
  assign running_all = MAX_WINDOW'(win_running_i);

  a_done_endable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   done_valid_i |->
                   (32'(done_i.job_id) < DISPATCH_WINDOW) && endable_all[done_i.job_id])
  else $error("hce_disp_chk: STATUS word for job id %0d, whose entry cannot end", done_i.job_id);

  a_retry_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   done_valid_i && (done_i.status == ST_RETRY) |-> running_all[done_i.job_id])
  else $error("hce_disp_chk: ST_RETRY for job id %0d, which does not run", done_i.job_id);

  a_win_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(win_count_i) == $countones(
      win_valid_i
  ))
  else $error("hce_disp_chk: window count differs from the valid entries");

  a_job_onehot0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(job_valid_i))
  else $error("hce_disp_chk: a job offered to more than one core");

  a_job_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (|(job_valid_i & ~job_ready_i)) |=>
                   (job_valid_i == $past(
      job_valid_i
  )) && $stable(
      job_i
  ))
  else $error("hce_disp_chk: core job offer changed before it was taken");

  a_abort_assigned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (abort_i & ~lane_assigned_i) == '0)
  else $error("hce_disp_chk: lane abort on a lane without a dispatcher job");

  a_ras_no_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ras_drop_i == '0)
  else $error("hce_disp_chk: RAS event lost at a full source FIFO");

  // -----------------------------------------------------------------------------------------------
  // New offers and the lane shadow
  // -----------------------------------------------------------------------------------------------
  logic offer_pend_q;  // an offer was not taken in the previous cycle
  logic new_offer;
  logic [CoreIdxW-1:0] offer_core;
  logic [NumTgt-1:0] offer_tgt;
  logic offer_pairs;
  hce_tree_params_t offer_tp;
  logic [NumTgt-1:0] occ_q;  // lane holds a job (shadow)
  logic [NumTgt-1:0] occ_pairs_q;  // ... of the SHA-224/256 class
  logic [NumTgt-1:0] occ_live;  // including the offer that starts now
  logic [NumTgt-1:0] pairs_live;
  logic [NumTgt-1:0] done_lane;
  logic [MAX_WINDOW-1:0] job_on_q;  // job id holds a lane (shadow)
  logic [LANE_ID_W-1:0] job_lane_q[MAX_WINDOW];
  logic [CoreIdxW-1:0] job_core_q[MAX_WINDOW];  // core of the latest attempt
  job_info_t job_info_q[MAX_WINDOW];
  logic [4:0] job_par_lane_q[MAX_WINDOW];  // bank lane of an ST_RETRY
  logic job_par_mid_q[MAX_WINDOW];  // ... or midstate word (DET_PAR_MID_BIT): RAM_MIDSTATE
  logic [NumTgt-1:0] job_tgts_q[MAX_WINDOW];  // lanes of the job (primary and copy)
  logic [MAX_WINDOW-1:0] job_vfy_q;  // the job runs verified (no residency record)
  logic offer_cpy;  // a new offer of a verified job's copy (VERIFY)
  logic offer_plain;  // any other new offer

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_pend_q <= 1'b0;
    end else begin
      offer_pend_q <= |(job_valid_i & ~job_ready_i);
    end
  end

  assign new_offer = (|job_valid_i) && !offer_pend_q;
  assign offer_cpy = VERIFY && new_offer && (job_i.vfy_role == VFY_ROLE_COPY);
  assign offer_plain = new_offer && !offer_cpy;
  // A small SHA-224/256 TREE job is of the pairing class too (hce_disp_pkg, job_tree_small).
  assign offer_tp = hce_tree_params_t'(job_i.params);
  assign offer_pairs = job_pairs(
      job_i.op, job_i.alg
  ) || job_tree_small(
      job_i.op, job_i.alg, offer_tp.leaf_count
  );

  always_comb begin
    offer_core = '0;
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      if (job_valid_i[c]) offer_core = CoreIdxW'(c);
    end
    offer_tgt = '0;
    if (new_offer) offer_tgt[LANES*offer_core+32'(job_i.lane)] = 1'b1;
    occ_live   = occ_q | offer_tgt;
    pairs_live = (occ_pairs_q & ~offer_tgt) | (offer_tgt & {NumTgt{offer_pairs}});
    done_lane  = '0;
    if (done_valid_i && job_on_q[done_i.job_id]) begin
      done_lane = job_tgts_q[done_i.job_id];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occ_q       <= '0;
      occ_pairs_q <= '0;
      job_on_q    <= '0;
    end else begin
      occ_q       <= occ_live & ~done_lane;
      occ_pairs_q <= pairs_live;
      if (done_valid_i) job_on_q[done_i.job_id] <= 1'b0;
      if (new_offer) job_on_q[job_i.job_id] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (offer_plain) begin
      job_lane_q[job_i.job_id] <= job_i.lane;
      job_core_q[job_i.job_id] <= offer_core;
      job_info_q[job_i.job_id] <= '{job_i.op, job_i.alg, job_i.flags, job_i.ctx_slot};
      job_tgts_q[job_i.job_id] <= offer_tgt;
      job_vfy_q[job_i.job_id]  <= (job_i.vfy_role == VFY_ROLE_PRIMARY);
    end
    if (offer_cpy) begin
      job_tgts_q[job_i.job_id] <= job_tgts_q[job_i.job_id] | offer_tgt;
    end
    if (done_valid_i && (done_i.status == ST_RETRY)) begin
      job_par_lane_q[done_i.job_id] <= done_i.detail[DET_PAR_LANE_LSB+:5];
      job_par_mid_q[done_i.job_id]  <= done_i.detail[DET_PAR_MID_BIT];
    end
  end

  a_lanes_shadow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   VERIFY ? ((occ_live & ~lane_assigned_i) == '0) : (lane_assigned_i == occ_live))
  else $error("hce_disp_chk: lane assignment differs from the offers and ends seen");

  a_one_job_per_lane :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (occ_q & offer_tgt) == '0)
  else $error("hce_disp_chk: a job offered to a lane that holds a job");

  // -----------------------------------------------------------------------------------------------
  // Placement, against the lane state of the cycle in which the job was chosen (the cycle
  // before its offer starts): free = neither busy in the cluster nor assigned.
  //   every job    : its lane was free;
  //   other class  : lane 0, and lane 1 of the core was free as well;
  //   SHA-224/256  : the other lane held a SHA-224/256-class job (pairing), or it was free
  //                  (idle core) and the job takes lane 0, or lane 1 with ctx_resident set;
  //                  an idle core only when no pair target existed or pairs were withheld;
  //   TREE         : lane 0 only (a small SHA-224/256 tree is of the pairing class, with the
  //                  lane-0 pair targets only).
  // -----------------------------------------------------------------------------------------------
  logic [NumTgt-1:0] lane_free;
  logic [NumTgt-1:0] lane_paired;  // holds a SHA-224/256-class job
  logic [NumTgt-1:0] pair_tgt;
  logic [NumTgt-1:0] lane_free_p;
  logic [NumTgt-1:0] lane_paired_p;
  logic              any_pair_p;
  logic              any_pair0_p;  // a pair target on lane 0 (the ones a TREE job may take)
  logic              pair_hold_p;
  logic [NumTgt-1:0] tgt_lane0;

  always_comb begin
    for (int unsigned t = 0; t < NumTgt; t++) begin
      tgt_lane0[t] = (t[0] == 1'b0);
    end
  end
  logic [TgtW-1:0] ot;  // offered target
  logic [TgtW-1:0] op_t;  // its partner lane

  always_comb begin
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      for (int unsigned l = 0; l < LANES; l++) begin
        lane_free[LANES*c+l]   = !lane_busy_i[c][l] && !lane_assigned_i[c][l];
        lane_paired[LANES*c+l] = occ_live[LANES*c+l] && pairs_live[LANES*c+l];
      end
    end
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      for (int unsigned l = 0; l < LANES; l++) begin
        pair_tgt[LANES*c+l] = lane_free[LANES*c+l] && lane_paired[LANES*c+1-l];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_free_p   <= '0;
      lane_paired_p <= '0;
      any_pair_p    <= 1'b0;
      any_pair0_p   <= 1'b0;
      pair_hold_p   <= 1'b0;
    end else begin
      lane_free_p   <= lane_free;
      lane_paired_p <= lane_paired;
      any_pair_p    <= |pair_tgt;
      any_pair0_p   <= |(pair_tgt & tgt_lane0);
      pair_hold_p   <= pair_hold_i;
    end
  end

  assign ot   = TgtW'(LANES * 32'(offer_core) + 32'(job_i.lane));
  assign op_t = TgtW'(LANES * 32'(offer_core) + 1 - 32'(job_i.lane));

  a_place_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) offer_plain |-> lane_free_p[ot])
  else $error("hce_disp_chk: job %0d offered to a lane that was not free", job_i.job_id);

  a_place_wide :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   offer_plain && !offer_pairs |-> (job_i.lane == 1'b0) && lane_free_p[op_t])
  else
    $error("hce_disp_chk: job %0d of the 64-bit class not on lane 0 of an idle core", job_i.job_id);

  // Every TREE job runs on lane 0 (its core's node stack and tree sequencer); with two tree
  // contexts per core a small SHA-224/256 tree (of the pairing class) may take lane 1.
  a_place_tree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   offer_plain && (job_i.op == OP_TREE) && ((TREE_JOBS == 1) || !offer_pairs) |->
                   (job_i.lane == 1'b0))
  else $error("hce_disp_chk: TREE job %0d offered on lane 1", job_i.job_id);

  a_place_pair :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   offer_plain && offer_pairs |->
                   lane_paired_p[op_t] ||
                   (lane_free_p[op_t] && ((job_i.lane == 1'b0) || job_i.ctx_resident)))
  else $error("hce_disp_chk: SHA-224/256 job %0d neither paired nor on an idle core", job_i.job_id);

  // Not checked with VERIFY: a job stamped RESERVED may not take a pair target on the reserved
  // core, and the core job does not carry the stamp.
  a_pair_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !VERIFY && offer_plain && offer_pairs && !lane_paired_p[op_t] |->
                   !((job_i.op == OP_TREE) ? any_pair0_p : any_pair_p) || pair_hold_p)
  else
    $error(
        "hce_disp_chk: SHA-224/256 job %0d took an idle core while a lane could pair", job_i.job_id
    );

  // -----------------------------------------------------------------------------------------------
  // Retry events: exactly with each new offer of a retried job, for the first attempt's core
  // and the bank lane of its ST_RETRY word
  // -----------------------------------------------------------------------------------------------
  // A job whose first attempt ended ST_RETRY owes one retry event until its retry is offered
  // or its ST_ABORTED word enters the dispatcher's status register (aborted while it waited for
  // the retry, or its ST_RETRY word came after the abort).
  logic                  sts_pend_q;  // the status register held a word not taken last cycle
  logic                  new_sts;  // a new word in the status register
  logic                  sts_owed;  // ... of a job that owes its retry event
  logic                  offer_owed;  // a new offer of a retried job
  logic [MAX_WINDOW-1:0] evt_owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sts_pend_q <= 1'b0;
      evt_owed_q <= '0;
    end else begin
      sts_pend_q <= sts_valid_i && !sts_ready_i;
      if (done_valid_i && (done_i.status == ST_RETRY)) evt_owed_q[done_i.job_id] <= 1'b1;
      if (new_sts) evt_owed_q[sts_job_id_i] <= 1'b0;
      if (offer_plain) evt_owed_q[job_i.job_id] <= 1'b0;
    end
  end

  assign new_sts    = sts_valid_i && !sts_pend_q;
  assign sts_owed   = new_sts && evt_owed_q[sts_job_id_i];
  assign offer_owed = offer_plain && job_i.retry;

  a_retry_evt_offer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   retry_evt_valid_i == (offer_owed || sts_owed))
  else $error("hce_disp_chk: retry event without a retried offer or aborted retry, or the reverse");

  a_retry_evt_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(offer_owed && sts_owed))
  else $error("hce_disp_chk: retried offer and aborted retry in one cycle (one event lost)");

  a_retry_evt_offer_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) offer_owed |-> evt_owed_q[job_i.job_id])
  else
    $error(
        "hce_disp_chk: job %0d offered with retry but its first attempt did not end ST_RETRY",
        job_i.job_id
    );

  a_retry_evt_payload :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   offer_owed |->
                   (retry_evt_i.ram ==
                    (job_par_mid_q[job_i.job_id] ? RAM_MIDSTATE : RAM_STATE_BANK)) &&
                   retry_evt_i.evt.corr && !retry_evt_i.evt.uncorr &&
                   (32'(retry_evt_i.core) == 32'(job_core_q[job_i.job_id])) &&
                   (retry_evt_i.evt.addr == 16'(job_par_lane_q[job_i.job_id])))
  else $error("hce_disp_chk: retry event payload of job %0d wrong", job_i.job_id);

  a_retry_evt_abort_payload :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sts_owed |->
                   (retry_evt_i.ram ==
                    (job_par_mid_q[sts_job_id_i] ? RAM_MIDSTATE : RAM_STATE_BANK)) &&
                   retry_evt_i.evt.corr && !retry_evt_i.evt.uncorr &&
                   (32'(retry_evt_i.core) == 32'(job_core_q[sts_job_id_i])) &&
                   (retry_evt_i.evt.addr == 16'(job_par_lane_q[sts_job_id_i])))
  else $error("hce_disp_chk: retry event payload of aborted job %0d wrong", sts_job_id_i);

  // -----------------------------------------------------------------------------------------------
  // Residency shadow: a job that saves its context and ends ST_OK leaves the context on its
  // core-lane (a 64-bit or Keccak job on both halves), and so does a SHA-384/512 or Keccak
  // CHAIN job (its midstate); dropped by an offer to an overlapping lane, by an offer of a job
  // on the same slot that may write it (not CHAIN or TREE), and by an invalidation of the slot.
  // -----------------------------------------------------------------------------------------------
  logic      [NumTgt-1:0]      res_q;
  logic      [NumTgt-1:0]      res_wide_q;
  logic      [NumTgt-1:0][7:0] res_slot_q;
  logic      [NumTgt-1:0]      res_drop;
  logic      [NumTgt-1:0]      res_live;
  logic      [NumTgt-1:0]      res_set;
  logic      [NumTgt-1:0]      res_live_p;
  logic      [NumTgt-1:0][7:0] res_slot_p;
  logic      [     255:0]      slot_valid_p;  // store slot valid bits of the decision cycle
  logic                        offer_uses_ctx;
  logic                        res_set_drop;
  job_info_t                   done_job;

  assign offer_uses_ctx = !job_reads_ctx_only(
      job_i.op
  ) && job_uses_ctx(
      job_i.op, job_i.flags.first, job_i.flags.last, job_i.flags.squeeze
  );
  assign done_job = job_info_q[done_i.job_id];

  always_comb begin
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      for (int unsigned l = 0; l < LANES; l++) begin
        res_drop[LANES*c+l] =
            (new_offer && (32'(offer_core) == c) &&
             (!offer_pairs || res_wide_q[LANES*c+l] || (32'(job_i.lane) == l))) ||
            (new_offer && offer_uses_ctx && (res_slot_q[LANES*c+l] == job_i.ctx_slot)) ||
            (ctx_inval_valid_i && (res_slot_q[LANES*c+l] == 8'(ctx_inval_slot_i)));
      end
    end
    res_live = res_q & ~res_drop;
    // A record written in this cycle is dropped by an invalidation of its own slot.
    res_set_drop = ctx_inval_valid_i && (done_job.ctx_slot == 8'(ctx_inval_slot_i));
    res_set = '0;
    if (done_valid_i && job_on_q[done_i.job_id] && !job_vfy_q[done_i.job_id] &&
        (done_i.status == ST_OK) && job_saves_ctx(
            done_job.op,
            done_job.alg,
            done_job.flags.first,
            done_job.flags.last,
            done_job.flags.squeeze,
            done_job.flags.xof
        ) || (done_valid_i && job_on_q[done_i.job_id] && (done_i.status == ST_OK) && job_keeps_mid(
            done_job.op, done_job.alg
        ))) begin
      res_set[LANES*job_core_q[done_i.job_id]+32'(job_lane_q[done_i.job_id])] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_q      <= '0;
      res_live_p <= '0;
    end else begin
      res_q      <= (res_q & ~res_drop) | (res_set & {NumTgt{!res_set_drop}});
      res_live_p <= res_live;
    end
  end

  always_ff @(posedge clk_i) begin
    res_slot_p   <= res_slot_q;
    slot_valid_p <= 256'(ctx_slot_valid_i);
    for (int unsigned t = 0; t < NumTgt; t++) begin
      if (res_set[t]) begin
        res_slot_q[t] <= done_job.ctx_slot;
        res_wide_q[t] <= !job_pairs(done_job.op, done_job.alg);
      end
    end
  end

  a_resident_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   new_offer && job_i.ctx_resident |->
                   res_live_p[ot] && (res_slot_p[ot] == job_i.ctx_slot))
  else
    $error(
        "hce_disp_chk: job %0d marked resident on a lane that does not hold slot %0d",
        job_i.job_id,
        job_i.ctx_slot
    );

  // A context the store has invalidated is never resident, even before the store reports the
  // invalidation (the report may lag the valid bit).
  a_resident_slot_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   new_offer && job_i.ctx_resident |-> slot_valid_p[job_i.ctx_slot])
  else
    $error(
        "hce_disp_chk: job %0d marked resident on slot %0d, which the store has not valid",
        job_i.job_id,
        job_i.ctx_slot
    );

  // -----------------------------------------------------------------------------------------------
  // Recomputation (VERIFY): the copy follows its primary
  // -----------------------------------------------------------------------------------------------
  if (VERIFY) begin : gen_vfy
    logic                 take;
    logic                 prm_wait_q;  // a primary was taken, its copy not yet
    logic [ JOB_ID_W-1:0] prm_id_q;
    logic [ CoreIdxW-1:0] prm_core_q;
    logic [LANE_ID_W-1:0] prm_lane_q;
    logic [ STREAM_W-1:0] prm_peer_q;
    logic [          3:0] since_q;  // cycles since the primary's take (saturating)
    logic [ CoreIdxW-1:0] take_core;

    assign take = |(job_valid_i & job_ready_i);
    always_comb begin
      take_core = '0;
      for (int unsigned c = 0; c < NUM_CORES; c++) begin
        if (job_valid_i[c]) take_core = CoreIdxW'(c);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        prm_wait_q <= 1'b0;
        since_q    <= '0;
      end else begin
        if (take && (job_i.vfy_role == VFY_ROLE_PRIMARY)) begin
          prm_wait_q <= 1'b1;
          since_q    <= 4'd1;
        end else begin
          if (take && (job_i.vfy_role == VFY_ROLE_COPY)) prm_wait_q <= 1'b0;
          if (since_q != 4'hF) since_q <= since_q + 4'd1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (take && (job_i.vfy_role == VFY_ROLE_PRIMARY)) begin
        prm_id_q   <= job_i.job_id;
        prm_core_q <= take_core;
        prm_lane_q <= job_i.lane;
        prm_peer_q <= job_i.vfy_peer;
      end
    end

    a_vfy_copy_follows :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     offer_cpy |-> prm_wait_q && (job_i.job_id == prm_id_q))
    else $error("hce_disp_chk: copy of job %0d offered without its primary's take", job_i.job_id);

    a_vfy_no_offer_between :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     prm_wait_q && (|job_valid_i) |-> (job_i.vfy_role == VFY_ROLE_COPY))
    else $error("hce_disp_chk: another job offered between a primary's take and its copy's");

    a_vfy_lag :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     take && (job_i.vfy_role == VFY_ROLE_COPY) |-> 32'(since_q) >= VFY_LAG)
    else
      $error(
          "hce_disp_chk: copy of job %0d taken %0d cycles after its primary (< VFY_LAG)",
          job_i.job_id,
          since_q
      );

    a_vfy_other_core :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     offer_cpy |-> (offer_core != prm_core_q))
    else $error("hce_disp_chk: copy of job %0d offered on its primary's core", job_i.job_id);

    a_vfy_peers :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     offer_cpy |->
                     (prm_peer_q == {CORE_ID_W'(offer_core), job_i.lane}) &&
                     (job_i.vfy_peer == {CORE_ID_W'(prm_core_q), prm_lane_q}) &&
                     !job_i.ctx_resident)
    else $error("hce_disp_chk: copy of job %0d: peer streams or residency wrong", job_i.job_id);

    a_vfy_no_resident :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     new_offer && (job_i.vfy_role != VFY_ROLE_NONE) |-> !job_i.ctx_resident)
    else $error("hce_disp_chk: verified job %0d started from a resident context", job_i.job_id);
  end

endmodule
