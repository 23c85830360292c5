// hce_disp_sel: selection and placement of the dispatcher (eclk).
// Function : chooses the job that enters the issue register and its core and lane. Targets:
//            the lanes of cores with both lanes idle and unassigned, and pair targets (a free
//            lane whose partner runs a SHA-224/256-class job). A SHA-224/256-class job may take
//            either; every other job only lane 0 of an idle core. An entry is eligible when its
//            order allows the start and a target for its class exists; the oldest eligible
//            entry is chosen. Target preference: SHA-224/256 class: the resident lane if it is
//            a pair target, the lowest pair target, the resident lane of an idle core, lane 0
//            of the lowest idle core; other jobs: the resident core if idle, the lowest idle
//            core. A job leaving the job FIFO takes the same choice (bypass) when no window
//            entry is eligible. While an older job that needs a whole core waits, pair targets
//            are withheld after PAIR_BYPASS_MAX SHA-224/256 jobs paired past it.
//            VERIFY: a verified entry is eligible only with a free compare channel and a copy
//            target on a core other than its primary target's (the copy's class rules, no
//            residency); both targets are taken in the same decision. A job stamped RESERVED
//            never takes the reserved core as its (primary) target; its copy only takes it.
// Latency  : combinational into the issue register (a few AND-OR levels, see the unit page).
// Handshake: fill_o is a pulse; the decision is taken only while iss_free_i is high.
module hce_disp_sel
  import hce_pkg::*;
  import hce_disp_pkg::*;
#(
    parameter int unsigned NUM_CORES = 4,
    parameter int unsigned DISPATCH_WINDOW = 16,
    parameter int unsigned PAIR_BYPASS_MAX = 8,
    parameter int unsigned TREE_JOBS = 1,  // tree contexts per core (1 or 2)
    parameter bit VERIFY = 0,  // recomputation: copy targets
    localparam int unsigned NumTgt = NUM_CORES * LANES,
    localparam int unsigned CoreIdxW = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1
) (
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    // Window entries
    input  logic          [DISPATCH_WINDOW-1:0]                      ent_ord_ok_i,
    input  logic          [DISPATCH_WINDOW-1:0]                      ent_pairs_i,
    input  logic          [DISPATCH_WINDOW-1:0][DISPATCH_WINDOW-1:0] older_i,
    input  hce_core_job_t [DISPATCH_WINDOW-1:0]                      ent_job_i,
    input  logic          [DISPATCH_WINDOW-1:0][         NumTgt-1:0] ent_hit_i,
    input  hce_job_vfy_t  [DISPATCH_WINDOW-1:0]                      ent_vfy_i,
    // Entering job
    input  logic                                                     alloc_i,
    input  logic                                                     alloc_ord_ok_i,
    input  logic                                                     alloc_pairs_i,
    input  hce_core_job_t                                            alloc_job_i,
    input  logic          [         NumTgt-1:0]                      alloc_hit_i,
    input  hce_job_vfy_t                                             alloc_vfy_i,
    // A compare channel is free (VERIFY)
    input  logic                                                     vfy_ch_free_i,
    // Lane state: cluster busy, dispatcher assignment and class record
    input  logic          [      NUM_CORES-1:0][          LANES-1:0] lane_busy_i,
    input  logic          [      NUM_CORES-1:0][          LANES-1:0] lane_assigned_i,
    input  logic          [      NUM_CORES-1:0][          LANES-1:0] lane_pairs_i,
    // Issue register free (empty, or its job taken in this cycle)
    input  logic                                                     iss_free_i,
    // Decision
    output logic                                                     fill_o,
    output logic          [DISPATCH_WINDOW-1:0]                      fill_ent_o,
    output logic                                                     fill_bypass_o,
    output logic          [      NUM_CORES-1:0][          LANES-1:0] fill_tgt_o,
    output logic          [       CoreIdxW-1:0]                      fill_core_o,
    output logic          [      LANE_ID_W-1:0]                      fill_lane_o,
    output logic                                                     fill_pairs_o,
    output hce_core_job_t                                            fill_job_o,
    // The filled job is verified: its copy's lane (in fill_tgt_o as well) and its stamp
    output logic                                                     fill_vfy_o,
    output logic          [      NUM_CORES-1:0][          LANES-1:0] fill_cpy_tgt_o,
    output logic          [       CoreIdxW-1:0]                      fill_cpy_core_o,
    output logic          [      LANE_ID_W-1:0]                      fill_cpy_lane_o,
    output hce_job_vfy_t                                             fill_jvfy_o
);

  if (NUM_CORES < 1 || NUM_CORES > MAX_CORES) begin : gen_err_cores
    $error("hce_disp_sel: NUM_CORES must be 1..4");
  end
  if (DISPATCH_WINDOW < 4 || DISPATCH_WINDOW > MAX_WINDOW) begin : gen_err_window
    $error("hce_disp_sel: DISPATCH_WINDOW must be 4..16");
  end
  if (PAIR_BYPASS_MAX < 1 || PAIR_BYPASS_MAX > 255) begin : gen_err_bypass
    $error("hce_disp_sel: PAIR_BYPASS_MAX must be 1..255");
  end
  if (VERIFY && NUM_CORES < 2) begin : gen_err_verify
    $error("hce_disp_sel: VERIFY needs at least 2 cores");
  end

  localparam int unsigned CoreJobW = $bits(hce_core_job_t);
  localparam int unsigned HoldCntW = $clog2(PAIR_BYPASS_MAX + 1);

  // Lowest set bit of a target vector (prefix OR, no carry chain).
  function automatic logic [NumTgt-1:0] lowest_one(logic [NumTgt-1:0] v);
    logic [NumTgt-1:0] one;
    logic              seen;
    seen = 1'b0;
    for (int unsigned t = 0; t < NumTgt; t++) begin
      one[t] = v[t] && !seen;
      seen   = seen || v[t];
    end
    return one;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Targets from the lane state (target t = LANES * core + lane)
  // ---------------------------------------------------------------------------------------------
  logic [   NumTgt-1:0] lane_free;
  logic [   NumTgt-1:0] tgt_idle0;  // lane 0 of a core with both lanes free
  logic [   NumTgt-1:0] tgt_idle;  // either lane of such a core
  logic [   NumTgt-1:0] tgt_pair;  // free lane beside a SHA-224/256-class job
  logic [NUM_CORES-1:0] core_idle;
  logic                 any_idle;
  logic                 any_pair;
  logic                 pair_hold_q;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      for (int unsigned l = 0; l < LANES; l++) begin
        lane_free[LANES*c+l] = !lane_assigned_i[c][l] && !lane_busy_i[c][l];
      end
    end
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      core_idle[c] = lane_free[LANES*c] && lane_free[LANES*c+1];
      for (int unsigned l = 0; l < LANES; l++) begin
        tgt_idle0[LANES*c+l] = core_idle[c] && (l == 0);
        tgt_idle[LANES*c+l] = core_idle[c];
        tgt_pair[LANES*c+l]  = lane_free[LANES*c+l] && lane_assigned_i[c][1-l] &&
            lane_pairs_i[c][1-l] && !pair_hold_q;
      end
    end
  end

  assign any_idle = |core_idle;
  assign any_pair = |tgt_pair;

  // A TREE job takes lane 0 only: its targets are masked to the lane-0 ones. With two tree
  // contexts per core a small SHA-224/256 tree (of the pairing class) takes either lane, as
  // the other jobs of its class: a tree beside a tree runs on the other context.
  logic [NumTgt-1:0] tgt_lane0;
  logic              any_pair0;
  always_comb begin
    for (int unsigned t = 0; t < NumTgt; t++) begin
      tgt_lane0[t] = (t[0] == 1'b0);
    end
  end
  assign any_pair0 = |(tgt_pair & tgt_lane0);

  // Target of a job of the given class with the given residency hits.
  function automatic logic [NumTgt-1:0] pick_tgt(logic pairs, logic [NumTgt-1:0] hit,
                                                 logic [NumTgt-1:0] pair, logic [NumTgt-1:0] idle,
                                                 logic [NumTgt-1:0] idle0);
    logic [NumTgt-1:0] hit_pair;
    logic [NumTgt-1:0] hit_idle;
    logic [NumTgt-1:0] hit_idle0;
    logic [NumTgt-1:0] v;
    hit_pair  = hit & pair;
    hit_idle  = hit & idle;
    hit_idle0 = hit & idle0;
    if (pairs) begin
      v = (|hit_pair) ? hit_pair : (|pair) ? pair : (|hit_idle) ? hit_idle : idle0;
    end else begin
      v = (|hit_idle0) ? hit_idle0 : idle0;
    end
    return lowest_one(v);
  endfunction

  // Both lanes of every core that has a bit in v.
  function automatic logic [NumTgt-1:0] tgt_cores(logic [NumTgt-1:0] v);
    logic [NumTgt-1:0] m;
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      m[LANES*c]   = v[LANES*c] || v[LANES*c+1];
      m[LANES*c+1] = v[LANES*c] || v[LANES*c+1];
    end
    return m;
  endfunction

  // The lanes of the reserved core of a job stamped RESERVED, else none (VERIFY).
  function automatic logic [NumTgt-1:0] rsv_tgts(hce_vfy_mode_e mode, logic [CORE_ID_W-1:0] core);
    logic [NumTgt-1:0] m;
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      m[LANES*c]   = VERIFY && (mode == VFY_RESERVED) && (32'(core) == c);
      m[LANES*c+1] = m[LANES*c];
    end
    return m;
  endfunction

  // Copy target of a verified job: its class rules without residency, on a core other than the
  // primary target's; under RESERVED only on the reserved core.
  function automatic logic [NumTgt-1:0] pick_cpy(logic pairs, hce_vfy_mode_e mode,
                                                 logic [CORE_ID_W-1:0] core, logic [NumTgt-1:0] prm,
                                                 logic [NumTgt-1:0] lmask, logic [NumTgt-1:0] pair,
                                                 logic [NumTgt-1:0] idle, logic [NumTgt-1:0] idle0);
    logic [NumTgt-1:0] base;
    base = ((mode == VFY_RESERVED) ? rsv_tgts(mode, core) : '1) & lmask & ~tgt_cores(prm);
    return pick_tgt(pairs, '0, pair & base, idle & base, idle0 & base);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Eligibility and oldest-first selection over the window
  // ---------------------------------------------------------------------------------------------
  logic [DISPATCH_WINDOW-1:0]             ent_elig;
  logic [DISPATCH_WINDOW-1:0]             ent_oldest;
  logic [DISPATCH_WINDOW-1:0][NumTgt-1:0] ent_tgt;
  logic [DISPATCH_WINDOW-1:0]             ent_res;

  logic [DISPATCH_WINDOW-1:0]             ent_tree;
  logic [DISPATCH_WINDOW-1:0]             ent_lane0;  // lane 0 only
  logic [DISPATCH_WINDOW-1:0][NumTgt-1:0] ent_mask;
  logic [DISPATCH_WINDOW-1:0][NumTgt-1:0] ent_pmask;  // primary targets (reserved core out)
  logic [DISPATCH_WINDOW-1:0][NumTgt-1:0] ent_ctgt;  // copy target (VERIFY)
  logic [DISPATCH_WINDOW-1:0]             ent_elig_base;  // order and targets (no VERIFY)
  logic [DISPATCH_WINDOW-1:0]             ent_place;  // order and targets allow the start
  logic [DISPATCH_WINDOW-1:0]             ent_vfy_wait;  // verified, may start, no targets
  logic [DISPATCH_WINDOW-1:0]             ent_vfy_held;  // younger than a waiting verified job

  always_comb begin
    for (int unsigned i = 0; i < DISPATCH_WINDOW; i++) begin
      ent_tree[i] = (ent_job_i[i].op == OP_TREE);
      ent_lane0[i] = ent_tree[i] && ((TREE_JOBS == 1) || !ent_pairs_i[i]);
      ent_mask[i] = ent_lane0[i] ? tgt_lane0 : '1;
      ent_elig_base[i] = ent_ord_ok_i[i] && (any_idle ||
          (ent_pairs_i[i] && (ent_lane0[i] ? any_pair0 : any_pair)));
      ent_tgt[i] = pick_tgt(
        ent_pairs_i[i],
        ent_hit_i[i] & ent_mask[i],
        tgt_pair & ent_mask[i],
        tgt_idle & ent_mask[i],
        tgt_idle0
      );
      ent_res[i] = |(ent_tgt[i] & ent_hit_i[i]);
      ent_place[i] = ent_elig_base[i];
      ent_pmask[i] = '1;
      ent_ctgt[i] = '0;
      // VERIFY (a constant): the same choice with the reserved core masked, and the copy.
      if (VERIFY) begin
        ent_pmask[i] = ent_mask[i] & ~rsv_tgts(ent_vfy_i[i].cfg.mode, ent_vfy_i[i].cfg.core);
        ent_tgt[i] = pick_tgt(
          ent_pairs_i[i],
          ent_hit_i[i] & ent_pmask[i],
          tgt_pair & ent_pmask[i],
          tgt_idle & ent_pmask[i],
          tgt_idle0 & ent_pmask[i]
        );
        ent_ctgt[i] = pick_cpy(
          ent_pairs_i[i],
          ent_vfy_i[i].cfg.mode,
          ent_vfy_i[i].cfg.core,
          ent_tgt[i],
          ent_mask[i],
          tgt_pair,
          tgt_idle,
          tgt_idle0
        );
        ent_place[i] = ent_ord_ok_i[i] && (|ent_tgt[i]) &&
            (!ent_vfy_i[i].en || (vfy_ch_free_i && (|ent_ctgt[i])));
        ent_res[i] = |(ent_tgt[i] & ent_hit_i[i]) && !ent_vfy_i[i].en;
        if (!ent_vfy_i[i].en) ent_ctgt[i] = '0;
      end
    end
  end

  // Verified-job hold (VERIFY): a verified entry whose order allows the start but that lacks a
  // primary and a copy target on two cores (or a channel) holds every younger entry off the
  // idle cores; younger jobs may still take pair targets (an unverified job only). Without the
  // hold a stream of younger jobs could keep fewer than two cores free for ever. The hold ends
  // when the verified entry is placed; running jobs end, so the cores drain and it is placed.
  always_comb begin
    for (int unsigned i = 0; i < DISPATCH_WINDOW; i++) begin
      ent_vfy_wait[i] = VERIFY && ent_ord_ok_i[i] && ent_vfy_i[i].en && !ent_place[i];
    end
    for (int unsigned i = 0; i < DISPATCH_WINDOW; i++) begin
      ent_vfy_held[i] = 1'b0;
      for (int unsigned j = 0; j < DISPATCH_WINDOW; j++) begin
        if (ent_vfy_wait[j] && older_i[j][i]) ent_vfy_held[i] = 1'b1;
      end
      ent_elig[i] = ent_place[i] &&
          (!ent_vfy_held[i] || (!ent_vfy_i[i].en && (|(ent_tgt[i] & tgt_pair))));
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < DISPATCH_WINDOW; i++) begin
      ent_oldest[i] = ent_elig[i];
      for (int unsigned j = 0; j < DISPATCH_WINDOW; j++) begin
        if (ent_elig[j] && older_i[j][i]) ent_oldest[i] = 1'b0;
      end
    end
  end

  // One-hot AND-OR mux of the chosen entry's job, target and residency.
  localparam int unsigned JobVfyW = $bits(hce_job_vfy_t);

  logic [CoreJobW-1:0] win_job_bits;
  logic [  NumTgt-1:0] win_tgt;
  logic                win_res;
  logic                win_pairs;
  logic [  NumTgt-1:0] win_ctgt;
  logic [ JobVfyW-1:0] win_vfy_bits;

  always_comb begin
    win_job_bits = '0;
    win_tgt      = '0;
    win_res      = 1'b0;
    win_pairs    = 1'b0;
    win_ctgt     = '0;
    win_vfy_bits = '0;
    for (int unsigned i = 0; i < DISPATCH_WINDOW; i++) begin
      win_job_bits = win_job_bits | (ent_job_i[i] & {CoreJobW{ent_oldest[i]}});
      win_tgt      = win_tgt | (ent_tgt[i] & {NumTgt{ent_oldest[i]}});
      win_res      = win_res | (ent_res[i] && ent_oldest[i]);
      win_pairs    = win_pairs | (ent_pairs_i[i] && ent_oldest[i]);
      win_ctgt     = win_ctgt | (ent_ctgt[i] & {NumTgt{ent_oldest[i]}});
      win_vfy_bits = win_vfy_bits | (ent_vfy_i[i] & {JobVfyW{ent_oldest[i]}});
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Bypass: the entering job, when no window entry is eligible (oldest-first is kept: nothing
  // older can start in this cycle)
  // ---------------------------------------------------------------------------------------------
  logic              win_any;
  logic              byp;
  logic [NumTgt-1:0] byp_tgt;
  logic              byp_res;

  logic              alloc_tree;
  logic              alloc_lane0;
  logic [NumTgt-1:0] alloc_mask;

  assign alloc_tree = (alloc_job_i.op == OP_TREE);
  assign alloc_lane0 = alloc_tree && ((TREE_JOBS == 1) || !alloc_pairs_i);
  assign alloc_mask = alloc_lane0 ? tgt_lane0 : '1;
  assign win_any = |ent_elig;
  logic [NumTgt-1:0] alloc_pmask;
  logic [NumTgt-1:0] byp_ptgt;  // VERIFY: the primary target with the reserved core masked
  logic [NumTgt-1:0] byp_ctgt;
  logic              byp_place;  // a target (and, if verified, a copy target and a channel)

  assign alloc_pmask = alloc_mask & ~rsv_tgts(alloc_vfy_i.cfg.mode, alloc_vfy_i.cfg.core);
  assign byp_ptgt = pick_tgt(
      alloc_pairs_i,
      alloc_hit_i & alloc_pmask,
      tgt_pair & alloc_pmask,
      tgt_idle & alloc_pmask,
      tgt_idle0 & alloc_pmask
  );
  assign byp_ctgt = alloc_vfy_i.en ? pick_cpy(
      alloc_pairs_i,
      alloc_vfy_i.cfg.mode,
      alloc_vfy_i.cfg.core,
      byp_ptgt,
      alloc_mask,
      tgt_pair,
      tgt_idle,
      tgt_idle0
  ) : '0;

  if (VERIFY) begin : gen_byp_vfy
    assign byp_tgt = byp_ptgt;
    assign byp_res = |(byp_ptgt & alloc_hit_i) && !alloc_vfy_i.en;
    // The entering job is younger than every entry: held off the idle cores as above.
    assign byp_place = (|byp_ptgt) && (!alloc_vfy_i.en || (vfy_ch_free_i && (|byp_ctgt))) &&
        (!(|ent_vfy_wait) || (!alloc_vfy_i.en && (|(byp_ptgt & tgt_pair))));
  end else begin : gen_byp
    assign byp_tgt = pick_tgt(
        alloc_pairs_i,
        alloc_hit_i & alloc_mask,
        tgt_pair & alloc_mask,
        tgt_idle & alloc_mask,
        tgt_idle0
    );
    assign byp_res = |(byp_tgt & alloc_hit_i);
    assign byp_place = any_idle || (alloc_pairs_i && (alloc_lane0 ? any_pair0 : any_pair));
  end
  assign byp = alloc_i && alloc_ord_ok_i && byp_place && !win_any && iss_free_i;

  logic          [NumTgt-1:0] tgt;
  logic          [NumTgt-1:0] ctgt;  // copy target (VERIFY), zero for an unverified job
  hce_job_vfy_t               jvfy;
  hce_core_job_t              job;

  assign fill_o         = (win_any && iss_free_i) || byp;
  assign fill_ent_o     = (iss_free_i) ? ent_oldest : '0;
  assign fill_bypass_o  = byp;
  assign tgt            = byp ? byp_tgt : win_tgt;
  assign ctgt           = byp ? byp_ctgt : win_ctgt;
  assign jvfy           = byp ? alloc_vfy_i : hce_job_vfy_t'(win_vfy_bits);
  // Both lanes of a verified job are reserved in the decision's cycle.
  assign fill_tgt_o     = fill_o ? (tgt | ctgt) : '0;
  assign fill_pairs_o   = byp ? alloc_pairs_i : win_pairs;
  assign fill_vfy_o     = fill_o && jvfy.en;
  assign fill_cpy_tgt_o = fill_o ? ctgt : '0;
  assign fill_jvfy_o    = jvfy;

  always_comb begin
    fill_core_o     = '0;
    fill_lane_o     = '0;
    fill_cpy_core_o = '0;
    fill_cpy_lane_o = '0;
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      if (|tgt[LANES*c+:LANES]) fill_core_o = CoreIdxW'(c);
      if (tgt[LANES*c+1]) fill_lane_o = 1'b1;
      if (|ctgt[LANES*c+:LANES]) fill_cpy_core_o = CoreIdxW'(c);
      if (ctgt[LANES*c+1]) fill_cpy_lane_o = 1'b1;
    end
  end

  always_comb begin
    job              = byp ? alloc_job_i : hce_core_job_t'(win_job_bits);
    job.lane         = fill_lane_o;
    job.ctx_resident = byp ? byp_res : win_res;
    job.vfy_role     = jvfy.en ? VFY_ROLE_PRIMARY : VFY_ROLE_NONE;
    job.vfy_peer     = jvfy.en ? {CORE_ID_W'(fill_cpy_core_o), fill_cpy_lane_o} : '0;
  end
  assign fill_job_o = job;

  // ---------------------------------------------------------------------------------------------
  // Pair hold: a job that needs a whole core waits (its order allows the start) while no core
  // is idle. Each SHA-224/256 job placed on a pair target meanwhile counts; at PAIR_BYPASS_MAX
  // pair targets are withheld, so the cores drain and the waiting job (or an older one) gets
  // the first idle core. The count restarts once no such job waits.
  // ---------------------------------------------------------------------------------------------
  logic                wide_blocked;
  logic                pair_fill;
  logic [HoldCntW-1:0] hold_cnt_q;

  assign wide_blocked = |(ent_ord_ok_i & ~ent_pairs_i) && !any_idle;
  assign pair_fill    = fill_o && (|(tgt & tgt_pair));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_cnt_q  <= '0;
      pair_hold_q <= 1'b0;
    end else if (!wide_blocked) begin
      hold_cnt_q  <= '0;
      pair_hold_q <= 1'b0;
    end else if (pair_fill) begin
      hold_cnt_q  <= hold_cnt_q + 1'b1;
      pair_hold_q <= (32'(hold_cnt_q) + 1 >= PAIR_BYPASS_MAX);
    end
  end

endmodule
