// hce_cts_tree_ctl: stack controller of the tree sequencer (one or two lanes per tree).
// Function : holds the node stack's map (slot, height, first leaf, spill sequence, pending
//            lane per stack depth), the depth, the spilled and pushed counts, and decides one
//            step per cycle: combine the lowest two adjacent finished sibling entries (equal
//            height, left first leaf aligned to twice their size; the fold of the top two once
//            every leaf is pushed and nothing is pending) in a pass on a free lane, after a fill
//            read when the left child is spilled; else push the next leaf (after a spill burst
//            of the oldest on-chip entry at the limit); or, for one leaf, send the root. A
//            combine replaces both children at once by the pending parent (the entries above
//            move down one place); the lane's feedback marks it finished. The root pass goes
//            to lane 0; lane 1 then gets end_o, as after a lane release once lane 1's last
//            parent is written. Counts the core's spill bursts (its own and spill_ext_i).
// Latency  : a step per cycle; a pass is offered the cycle after its decision, the decision
//            one cycle after the feedback that made it possible.
// Handshake: pass_req_o[l] held until pass_taken_i[l] (or a kill); fill_req_o until fill_ack_i;
//            out_start_o only while out_busy_i is low. halt_i stops new steps. A kill ends the
//            job at once and starts no burst in its cycle; a start (only while idle) in a kill
//            cycle is the next job's.
module hce_cts_tree_ctl
  import hce_pkg::*;
  import hce_cluster_pkg::*;
#(
    parameter  int unsigned STACK_ENTRIES = 64,
    localparam int unsigned SLOT_W        = $clog2(STACK_ENTRIES),
    localparam int unsigned LIMIT_W       = SLOT_W + 1,
    localparam int unsigned LEAF_W        = $clog2(TREE_LEAVES_MAX + 1),
    localparam int unsigned DEPTH_W       = 4
) (
    input  logic                           clk_i,         // eclk
    input  logic                           rst_ni,        // async reset, active low
    // Job
    input  logic                           start_i,       // job start (only while idle)
    input  logic                           pair_i,        // with start_i: lane 1 joins
    input  logic                           release_i,     // give lane 1 up (paired job)
    input  logic                           kill_i,        // job dropped
    input  logic                           halt_i,        // error reported: no new step
    input  logic [ LEAF_W-1:0]             leaf_count_i,  // leaves of the job
    input  logic [LIMIT_W-1:0]             limit_i,       // on-chip entries at most
    input  logic [  DEPTH_W:0]             depth_cap_i,   // live entries at most
    output logic                           idle_o,        // no step of a job pending
    output logic                           done_o,        // pulse: one-leaf root sent
    // Leaves and template from the read scheduler
    input  logic                           tmpl_done_i,   // template complete
    input  logic                           leaf_ready_i,  // the next leaf is in its slot
    input  logic [ SLOT_W-1:0]             leaf_slot_i,   // its slot
    output logic                           push_o,        // it is pushed
    // Fill read of a spilled left child
    output logic                           fill_req_o,    // fill read wanted
    output logic [DEPTH_W-1:0]             fill_depth_o,  // its stack depth (scratch offset)
    output logic [        7:0]             fill_seq_o,    // spill sequence of its burst
    input  logic                           fill_ack_i,    // fill command loaded
    input  logic [ SLOT_W-1:0]             fill_slot_i,   // slot it fills (with fill_ack_i)
    input  logic                           fill_done_i,   // pulse: fill words written
    // Passes, one offer register per lane
    output logic [  LANES-1:0]             pass_req_o,    // pass offered on the lane
    input  logic [  LANES-1:0]             pass_taken_i,  // ... taken
    output logic [  LANES-1:0]             pass_first_o,  // the lane's first pass
    output logic [  LANES-1:0]             pass_last_o,   // the root pass
    output logic [  LANES-1:0][SLOT_W-1:0] left_slot_o,   // left child's slot (feedback)
    output logic [  LANES-1:0][SLOT_W-1:0] right_slot_o,  // right child's slot
    output logic [  LANES-1:0][       7:0] height_o,      // parent's height
    output logic [  LANES-1:0][      31:0] index_o,       // parent's index at its height
    output logic                           end_o,         // no further pass for lane 1
    // Feedback
    input  logic [  LANES-1:0]             fb_done_i,     // the lane's parent written
    // Output bursts
    output logic                           out_start_o,   // burst start
    output logic                           out_root_o,    // the burst is the one-leaf root
    output logic [ SLOT_W-1:0]             out_slot_o,    // slot it reads
    output logic [DEPTH_W-1:0]             out_depth_o,   // stack depth of a spilled entry
    input  logic                           out_busy_i,    // a burst runs
    input  logic                           out_done_i,    // pulse: burst complete
    input  logic                           spill_ext_i    // another context's spill burst
                                                          // started (core's sequence)
);

  // Live entries: pushes stop at depth_cap_i, the largest stack of the one-lane evaluation
  // of the job's leaf count (13 at 4,096 leaves). A pending parent may hold a combine back,
  // so without the cap the stack could grow past it; with it, a spilled entry's depth, and so
  // its scratch address, stays inside the caller's 64 bytes per live entry of that
  // evaluation. Once nothing is pending the stack is canonical, below the cap, so a push
  // always comes again.
  localparam int unsigned DEPTH_MAX = 1 << DEPTH_W;
  localparam int unsigned D_W = DEPTH_W + 1;

  if (STACK_ENTRIES < 2 || (1 << SLOT_W) != STACK_ENTRIES) begin : gen_err_entries
    $error("hce_cts_tree_ctl: STACK_ENTRIES must be a power of two");
  end
  if ($clog2(TREE_LEAVES_MAX) + 1 > DEPTH_MAX) begin : gen_err_depth
    $error("hce_cts_tree_ctl: the stack map must hold ceil(log2(TREE_LEAVES_MAX)) + 1 entries");
  end
  if (LANES != 2) begin : gen_err_lanes
    $error("hce_cts_tree_ctl: two lanes per core");
  end

  typedef enum logic [2:0] {
    ST_IDLE,   // no job
    ST_RUN,    // next stack step
    ST_SPILL,  // start the spill burst of the oldest on-chip entry
    ST_FILL,   // fill read of a spilled left child: command
    ST_FILLW,  // fill read: wait for its words
    ST_ROOT,   // one leaf: start the root output
    ST_ROOTW,  // one leaf: root output running
    ST_HALT    // error reported or root pass decided: wait for the kill or its taking
  } state_e;

  // Stack state
  state_e state_q;
  state_e state_d;
  logic [D_W-1:0] depth_q;
  logic [D_W-1:0] spilled_q;
  logic [LEAF_W-1:0] pushed_q;
  logic pair_q;
  logic rel_q;  // lane 1 released: no further pass on it
  logic last_q;  // the root pass is decided: no further step
  logic [LANES-1:0] first_q;
  logic [LANES-1:0] busy_q;  // the lane's pass is taken, its parent not yet written
  logic [SLOT_W-1:0] map_slot_q[DEPTH_MAX];
  logic [3:0] map_height_q[DEPTH_MAX];
  logic [11:0] map_start_q[DEPTH_MAX];
  logic [7:0] map_seq_q[DEPTH_MAX];
  logic [DEPTH_MAX-1:0] map_pend_q;  // the entry is a parent whose feedback is due
  logic [DEPTH_MAX-1:0] map_lane_q;  // ... on this lane
  logic [DEPTH_MAX-1:0] pend_d;
  logic [7:0] spill_cnt_q;
  logic [SLOT_W-1:0] fill_slot_q;
  // Pass offer registers
  logic [LANES-1:0] req_q;
  logic [LANES-1:0] last_lane_q;
  logic [LANES-1:0][SLOT_W-1:0] left_q;
  logic [LANES-1:0][SLOT_W-1:0] right_q;
  logic [LANES-1:0][7:0] height_q;
  logic [LANES-1:0][31:0] index_q;
  // Decision
  logic [DEPTH_MAX-2:0] sib;  // entries i and i+1 are finished siblings, the right on chip
  logic [DEPTH_W-1:0] cand_idx;
  logic cand_any;
  logic fold;
  logic any_pend;
  logic leaves_left;
  logic at_limit;
  logic need_fill;
  logic root_pass;
  logic [LANES-1:0] lane_free;
  logic lane_sel;
  logic lane_any;
  logic [3:0] par_height;
  logic [11:0] par_start;
  logic [DEPTH_W-1:0] spill_idx;
  logic [DEPTH_W-1:0] fill_idx;
  // Step strobes
  logic do_push;
  logic do_spill;
  logic do_pass;
  logic do_fill_done;
  logic out_start;
  logic out_root;

  // ---------------------------------------------------------------------------------------------
  // Candidates: adjacent finished siblings (a whole aligned subtree of the RFC 6962 tree, so
  // the pair is a node whatever the leaf count), lowest first; the fold of the top two
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned i = 0; i < DEPTH_MAX - 1; i++) begin
      sib[i] = (D_W'(i + 1) < depth_q) && !map_pend_q[i] && !map_pend_q[i+1] &&
          (map_height_q[i] == map_height_q[i+1]) && (map_height_q[i] < 4'd12) &&
          !map_start_q[i][map_height_q[i]] && (D_W'(i + 1) >= spilled_q);
    end
  end

  always_comb begin
    cand_idx = DEPTH_W'(depth_q - D_W'(2));
    for (int i = DEPTH_MAX - 2; i >= 0; i--) begin
      if (sib[i]) begin
        cand_idx = DEPTH_W'(i);
      end
    end
  end

  assign leaves_left = pushed_q != leaf_count_i;
  assign any_pend = map_pend_q != '0;
  assign fold = !leaves_left && !any_pend && (depth_q >= D_W'(2));
  assign cand_any = (sib != '0) || fold;
  assign root_pass = !leaves_left && (depth_q == D_W'(2));
  assign need_fill = spilled_q > D_W'(cand_idx);
  assign spill_idx = DEPTH_W'(spilled_q);
  assign fill_idx = DEPTH_W'(spilled_q - D_W'(1));
  assign at_limit = LIMIT_W'(depth_q - spilled_q) == limit_i;
  assign par_height = map_height_q[cand_idx] + 4'd1;
  assign par_start = map_start_q[cand_idx];

  // A lane takes a pass once its previous parent is written; the root pass goes to lane 0.
  assign lane_free[0] = !req_q[0] && !busy_q[0];
  assign lane_free[1] = pair_q && !rel_q && !req_q[1] && !busy_q[1] && !root_pass;
  assign lane_any = lane_free != '0;
  assign lane_sel = !lane_free[0];

  always_comb begin
    state_d      = state_q;
    do_push      = 1'b0;
    do_spill     = 1'b0;
    do_pass      = 1'b0;
    do_fill_done = 1'b0;
    out_start    = 1'b0;
    out_root     = 1'b0;
    case (state_q)
      ST_IDLE: ;
      ST_RUN: begin
        if (cand_any) begin
          if (need_fill) begin
            state_d = ST_FILL;
          end else if (tmpl_done_i && lane_any) begin
            do_pass = 1'b1;
            if (root_pass) begin
              state_d = ST_HALT;
            end
          end
        end else if (leaves_left) begin
          // At the limit a push waits while a parent is pending: its feedback may make a
          // combine that frees room, and a spill now could send out an entry that is about to
          // be combined (and so read straight back).
          if (leaf_ready_i && (depth_q < depth_cap_i)) begin
            if (!at_limit) begin
              do_push = 1'b1;
            end else if (!any_pend) begin
              state_d = ST_SPILL;
            end
          end
        end else if ((depth_q == D_W'(1)) && !any_pend) begin
          state_d = ST_ROOT;
        end
      end
      ST_SPILL: begin
        if (!out_busy_i) begin
          do_spill  = 1'b1;
          out_start = 1'b1;
          state_d   = ST_RUN;
        end
      end
      ST_FILL: begin
        if (fill_ack_i) begin
          state_d = ST_FILLW;
        end
      end
      ST_FILLW: begin
        if (fill_done_i) begin
          do_fill_done = 1'b1;
          state_d      = ST_RUN;
        end
      end
      ST_ROOT: begin
        if (!out_busy_i) begin
          out_start = 1'b1;
          out_root  = 1'b1;
          state_d   = ST_ROOTW;
        end
      end
      ST_ROOTW: begin
        if (out_done_i) begin
          state_d = ST_IDLE;
        end
      end
      ST_HALT: begin
        // The root pass leaves once taken; after an error the job waits for its kill.
        if (last_q && !req_q[0]) begin
          state_d = ST_IDLE;
        end
      end
      default: begin
        state_d = ST_IDLE;
      end
    endcase
    // After an error report no new step starts; a pass already offered stays offered until
    // it is taken or the kill comes.
    if (halt_i && !start_i && (state_d != ST_IDLE)) begin
      state_d   = ST_HALT;
      do_push   = 1'b0;
      do_spill  = 1'b0;
      do_pass   = 1'b0;
      out_start = 1'b0;
      out_root  = 1'b0;
    end
    // A kill drops the job at once: no output burst starts in its cycle (a spill burst would be
    // counted in the core's spill sequence after its job ended).
    if (kill_i) begin
      state_d   = ST_IDLE;
      do_spill  = 1'b0;
      do_pass   = 1'b0;
      out_start = 1'b0;
      out_root  = 1'b0;
    end
    // A start in the cycle of a kill (the previous job's end) belongs to the next job: the
    // sequencer is idle then, so nothing of the ended job is left to drop.
    if (start_i) begin
      state_d = ST_RUN;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Counts, lane state and offers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      depth_q   <= '0;
      spilled_q <= '0;
      pushed_q  <= '0;
      pair_q    <= 1'b0;
      last_q    <= 1'b0;
      first_q   <= '0;
      busy_q    <= '0;
      req_q     <= '0;
    end else if (start_i) begin
      depth_q   <= '0;
      spilled_q <= '0;
      pushed_q  <= '0;
      pair_q    <= pair_i;
      last_q    <= 1'b0;
      first_q   <= '1;
      busy_q    <= '0;
      req_q     <= '0;
    end else if (kill_i) begin
      busy_q <= '0;
      req_q  <= '0;
    end else begin
      if (do_push) begin
        depth_q  <= depth_q + D_W'(1);
        pushed_q <= pushed_q + 1'b1;
      end
      // A combine replaces both children by the pending parent at once.
      if (do_pass) begin
        depth_q <= depth_q - D_W'(1);
        last_q  <= root_pass;
      end
      if (do_spill) begin
        spilled_q <= spilled_q + D_W'(1);
      end
      if (do_fill_done) begin
        spilled_q <= spilled_q - D_W'(1);
      end
      for (int unsigned l = 0; l < LANES; l++) begin
        if (do_pass && (lane_sel == 1'(l))) begin
          req_q[l] <= 1'b1;
        end else if (pass_taken_i[l]) begin
          req_q[l] <= 1'b0;
        end
        if (pass_taken_i[l]) begin
          first_q[l] <= 1'b0;
          busy_q[l]  <= !last_lane_q[l];
        end else if (fb_done_i[l]) begin
          busy_q[l] <= 1'b0;
        end
      end
    end
  end

  // Offer registers (datapath, loaded with the decision).
  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < LANES; l++) begin
      if (do_pass && (lane_sel == 1'(l))) begin
        last_lane_q[l] <= root_pass;
        left_q[l]      <= map_slot_q[cand_idx];
        right_q[l]     <= map_slot_q[DEPTH_W'(cand_idx+DEPTH_W'(1))];
        height_q[l]    <= 8'(par_height);
        index_q[l]     <= 32'(par_start >> par_height);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stack map. Feedback marks clear the pending flag of the lane's parent (found by its lane
  // tag: the entries move); a combine writes the parent at the left child's place and moves
  // the entries above the right child down one place. Datapath fields are written by their
  // push or combine before they are read; the pending flags are reset.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    pend_d = map_pend_q;
    for (int unsigned i = 0; i < DEPTH_MAX; i++) begin
      if (map_pend_q[i] && fb_done_i[map_lane_q[i]]) begin
        pend_d[i] = 1'b0;
      end
    end
    if (do_pass) begin
      for (int unsigned i = 0; i < DEPTH_MAX; i++) begin
        if (DEPTH_W'(i) == cand_idx) begin
          pend_d[i] = !root_pass;
        end else if ((DEPTH_W'(i) > cand_idx) && (i < DEPTH_MAX - 1)) begin
          pend_d[i] = pend_d[i+1];
        end
      end
    end
    if (do_push) begin
      pend_d[DEPTH_W'(depth_q)] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_pend_q <= '0;
    end else if (start_i || kill_i) begin
      map_pend_q <= '0;
    end else begin
      map_pend_q <= pend_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (do_push) begin
      map_slot_q[DEPTH_W'(depth_q)]   <= leaf_slot_i;
      map_height_q[DEPTH_W'(depth_q)] <= 4'd0;
      map_start_q[DEPTH_W'(depth_q)]  <= 12'(pushed_q);
    end
    if (do_pass) begin
      for (int unsigned i = 0; i < DEPTH_MAX; i++) begin
        if (DEPTH_W'(i) == cand_idx) begin
          map_height_q[i] <= par_height;
          map_lane_q[i]   <= lane_sel;
        end else if ((DEPTH_W'(i) > cand_idx) && (i < DEPTH_MAX - 1)) begin
          map_slot_q[i]   <= map_slot_q[i+1];
          map_height_q[i] <= map_height_q[i+1];
          map_start_q[i]  <= map_start_q[i+1];
          map_seq_q[i]    <= map_seq_q[i+1];
          map_lane_q[i]   <= map_lane_q[i+1];
        end
      end
    end
    if (do_spill) begin
      map_seq_q[spill_idx] <= spill_cnt_q + 8'd1;
    end
    if (do_fill_done) begin
      map_slot_q[fill_idx] <= fill_slot_q;
    end
    if (fill_ack_i) begin
      fill_slot_q <= fill_slot_i;
    end
  end

  // The core's spill sequence: spill bursts issued since reset, wrapping (the write DMA counts
  // their BRESPs the same way), the other tree context's included (spill_ext_i; the two
  // contexts never start a burst in one cycle, the sum covers both anyway).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spill_cnt_q <= '0;
    end else if (do_spill || spill_ext_i) begin
      spill_cnt_q <= spill_cnt_q + 8'(do_spill) + 8'(spill_ext_i);
    end
  end

  // Lane release: taken while a paired job runs; cleared by the next start.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_q <= 1'b0;
    end else if (start_i) begin
      rel_q <= 1'b0;
    end else if (release_i && pair_q && (state_q != ST_IDLE)) begin
      rel_q <= 1'b1;
    end
  end

  // Sequence number of a fill. The read DMA releases a spill read while (done - seq) mod 256 is
  // below 128, so an entry spilled 128 or more bursts ago (a deep tree at a small limit: its
  // left subtree waits in the scratch buffer while the right one spills and fills) would be
  // held for ever behind its own number. Its burst is long complete (far fewer than 128 bursts
  // are in flight), so its read carries the current count instead: it waits at most for the
  // bursts still in flight. Only the newest spilled entry is ever filled.
  assign fill_seq_o = (((spill_cnt_q - map_seq_q[fill_idx]) & 8'h80) != 8'h00) ? spill_cnt_q :
      map_seq_q[fill_idx];

  // ---------------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------------
  assign idle_o = (state_q == ST_IDLE) && (req_q == '0);
  assign done_o = out_done_i & (state_q == ST_ROOTW) & ~kill_i;
  assign push_o = do_push;
  assign fill_req_o = state_q == ST_FILL;
  assign fill_depth_o = fill_idx;
  assign pass_req_o = req_q;
  assign pass_first_o = first_q;
  assign pass_last_o = last_lane_q & req_q;
  assign left_slot_o = left_q;
  assign right_slot_o = right_q;
  assign height_o = height_q;
  assign index_o = index_q;
  // Lane 1 has no further pass once the root pass is decided (lane 0 runs it), or once it is
  // released and its last pass has its parent written (a pass offered is taken and run).
  assign end_o = pair_q & (last_q | (rel_q & ~req_q[1] & ~busy_q[1]));
  assign out_start_o = out_start;
  assign out_root_o = out_root;
  assign out_slot_o = out_root ? map_slot_q[0] : map_slot_q[spill_idx];
  assign out_depth_o = spill_idx;

endmodule
