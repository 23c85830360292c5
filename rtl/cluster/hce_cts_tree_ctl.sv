// hce_cts_tree_ctl: stack controller of the tree sequencer.
// Function : holds the node stack's map (slot, height, first leaf and spill sequence per stack
//            depth), the depth, the spilled and pushed counts, and decides the next step from
//            the top two entries: combine them in a pass (after a fill read when the left
//            child is spilled), push the next leaf (after a spill burst of the oldest on-chip
//            entry at the on-chip limit), or, for one leaf, send the root. A pass's feedback
//            replaces both children by the parent. Counts the core's spill bursts and gives
//            each fill the sequence number of its burst.
// Latency  : a leaf push takes one cycle; the step after a feedback is decided with its last
//            word written (a pass is then requested in the next cycle); other steps are
//            decided one cycle after the previous step.
// Handshake: pass_req_o is held until pass_taken_i (or a kill); fill_req_o until fill_ack_i;
//            out_start_o only while out_busy_i is low. halt_i (error reported) stops new
//            steps. A kill ends the job at once and starts no burst in its cycle; a start
//            (only while idle) in a kill cycle is the next job's.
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
    input  logic               clk_i,         // eclk
    input  logic               rst_ni,        // async reset, active low
    // Job
    input  logic               start_i,       // job start (only while idle)
    input  logic               kill_i,        // job dropped
    input  logic               halt_i,        // error reported: no new step
    input  logic [ LEAF_W-1:0] leaf_count_i,  // leaves of the job
    input  logic [LIMIT_W-1:0] limit_i,       // on-chip entries at most
    output logic               idle_o,        // no step of a job pending
    output logic               done_o,        // pulse: one-leaf root sent
    // Leaves and template from the read scheduler
    input  logic               tmpl_done_i,   // template complete
    input  logic               leaf_ready_i,  // the next leaf is in its slot
    input  logic [ SLOT_W-1:0] leaf_slot_i,   // its slot
    output logic               push_o,        // it is pushed
    // Fill read of a spilled left child
    output logic               fill_req_o,    // fill read wanted (issued with a free slot)
    output logic [DEPTH_W-1:0] fill_depth_o,  // its stack depth (scratch offset)
    output logic [        7:0] fill_seq_o,    // spill sequence of its burst
    input  logic               fill_ack_i,    // fill command loaded
    input  logic [ SLOT_W-1:0] fill_slot_i,   // slot it fills (taken with fill_ack_i)
    input  logic               fill_done_i,   // pulse: fill words written
    // Pass
    output logic               pass_req_o,    // pass wanted
    input  logic               pass_taken_i,  // pass offered and taken
    output logic               pass_first_o,  // first pass of the job
    output logic               pass_last_o,   // the root pass
    output logic [ SLOT_W-1:0] left_slot_o,   // left child's slot
    output logic [ SLOT_W-1:0] right_slot_o,  // right child's slot
    output logic [        7:0] height_o,      // parent's height
    output logic [       31:0] index_o,       // parent's index at its height
    // Feedback
    output logic               fb_active_o,   // the pass's feedback is being written
    input  logic               fb_done_i,     // its last word written
    // Output bursts
    output logic               out_start_o,   // burst start
    output logic               out_root_o,    // the burst is the one-leaf root
    output logic [ SLOT_W-1:0] out_slot_o,    // slot it reads
    output logic [DEPTH_W-1:0] out_depth_o,   // stack depth of a spilled entry
    input  logic               out_busy_i,    // a burst runs
    input  logic               out_done_i     // pulse: burst complete
);

  // Live entries of a tree of TREE_LEAVES_MAX leaves: ceil(log2) + 1 = 13, in a 16-deep map.
  localparam int unsigned DEPTH_MAX = 1 << DEPTH_W;
  localparam int unsigned D_W = DEPTH_W + 1;

  if (STACK_ENTRIES < 2 || (1 << SLOT_W) != STACK_ENTRIES) begin : gen_err_entries
    $error("hce_cts_tree_ctl: STACK_ENTRIES must be a power of two");
  end
  if ($clog2(TREE_LEAVES_MAX) + 1 > DEPTH_MAX) begin : gen_err_depth
    $error("hce_cts_tree_ctl: the stack map must hold ceil(log2(TREE_LEAVES_MAX)) + 1 entries");
  end

  typedef enum logic [3:0] {
    ST_IDLE,   // no job
    ST_RUN,    // next stack step
    ST_SPILL,  // start the spill burst of the oldest on-chip entry
    ST_FILL,   // fill read of a spilled left child: command
    ST_FILLW,  // fill read: wait for its words
    ST_PASS,   // pass offered
    ST_FB,     // feedback of the pass being written
    ST_ROOT,   // one leaf: start the root output
    ST_ROOTW,  // one leaf: root output running
    ST_HALT    // error reported: wait for the kill
  } state_e;

  // Stack state
  state_e state_q;
  state_e state_d;
  logic [D_W-1:0] depth_q;
  logic [D_W-1:0] spilled_q;
  logic [LEAF_W-1:0] pushed_q;
  logic first_q;
  logic [SLOT_W-1:0] map_slot_q[DEPTH_MAX];
  logic [3:0] map_height_q[DEPTH_MAX];
  logic [11:0] map_start_q[DEPTH_MAX];
  logic [7:0] map_seq_q[DEPTH_MAX];
  logic [7:0] spill_cnt_q;
  logic [SLOT_W-1:0] fill_slot_q;
  // Decision inputs
  logic [DEPTH_W-1:0] top_idx;
  logic [DEPTH_W-1:0] below_idx;
  logic [DEPTH_W-1:0] spill_idx;
  logic [DEPTH_W-1:0] third_idx;
  logic fb_pass_next;
  logic two_up;
  logic combine;
  logic need_fill;
  logic at_limit;
  logic leaves_left;
  logic pass_last;
  logic [3:0] left_height;
  logic [11:0] left_start;
  // Step strobes
  logic do_push;
  logic do_spill;
  logic do_fb_done;
  logic do_fill_done;
  logic out_start;
  logic out_root;

  // ---------------------------------------------------------------------------------------------
  // Stack decision: the top two entries (depth - 1, depth - 2) and the oldest on-chip entry
  // ---------------------------------------------------------------------------------------------
  assign top_idx = DEPTH_W'(depth_q - D_W'(1));
  assign below_idx = DEPTH_W'(depth_q - D_W'(2));
  assign spill_idx = DEPTH_W'(spilled_q);
  assign two_up = depth_q >= D_W'(2);
  assign leaves_left = pushed_q != leaf_count_i;
  assign combine = two_up & ((map_height_q[top_idx] == map_height_q[below_idx]) | ~leaves_left);
  assign need_fill = spilled_q > D_W'(below_idx);
  // The step after a feedback, decided with it: the parent (depth - 2, height left + 1)
  // combines at once with the entry below it (depth - 3) when their heights match or every
  // leaf is pushed, and that entry is on chip; else the next step is decided in ST_RUN.
  assign third_idx = DEPTH_W'(depth_q - D_W'(3));
  assign fb_pass_next = (depth_q >= D_W'(3)) & (spilled_q <= D_W'(third_idx)) &
      ((map_height_q[third_idx] == (left_height + 4'd1)) | ~leaves_left);
  assign at_limit = LIMIT_W'(depth_q - spilled_q) == limit_i;
  assign pass_last = ~leaves_left & (depth_q == D_W'(2));
  assign left_height = map_height_q[below_idx];
  assign left_start = map_start_q[below_idx];

  always_comb begin
    state_d      = state_q;
    do_push      = 1'b0;
    do_spill     = 1'b0;
    do_fb_done   = 1'b0;
    do_fill_done = 1'b0;
    out_start    = 1'b0;
    out_root     = 1'b0;
    case (state_q)
      ST_IDLE: begin
        if (start_i) begin
          state_d = ST_RUN;
        end
      end
      ST_RUN: begin
        if (combine) begin
          if (need_fill) begin
            state_d = ST_FILL;
          end else if (tmpl_done_i) begin
            state_d = ST_PASS;
          end
        end else if (leaves_left) begin
          if (leaf_ready_i) begin
            if (at_limit) begin
              state_d = ST_SPILL;
            end else begin
              do_push = 1'b1;
            end
          end
        end else if (depth_q == D_W'(1)) begin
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
      ST_PASS: begin
        if (pass_taken_i) begin
          state_d = pass_last ? ST_IDLE : ST_FB;
        end
      end
      ST_FB: begin
        if (fb_done_i) begin
          do_fb_done = 1'b1;
          state_d    = fb_pass_next ? ST_PASS : ST_RUN;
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
        state_d = ST_HALT;
      end
      default: begin
        state_d = ST_IDLE;
      end
    endcase
    // After an error report no new step starts; a pass already offered stays offered until
    // it is taken or the kill comes.
    if (halt_i && !start_i && (state_d != ST_IDLE) && (state_q != ST_PASS)) begin
      state_d   = ST_HALT;
      do_push   = 1'b0;
      do_spill  = 1'b0;
      out_start = 1'b0;
      out_root  = 1'b0;
    end
    // A kill drops the job at once: no output burst starts in its cycle (a spill burst would be
    // counted in the core's spill sequence after its job ended).
    if (kill_i) begin
      state_d   = ST_IDLE;
      do_spill  = 1'b0;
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

  // Depth, spilled entries, pushed leaves. A pass leaves the depth alone; its feedback
  // replaces the two children by the parent (depth - 1). A spill moves the oldest on-chip
  // entry out; a fill brings the left child of the next pass back.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      depth_q   <= '0;
      spilled_q <= '0;
      pushed_q  <= '0;
      first_q   <= 1'b0;
    end else if (start_i) begin
      depth_q   <= '0;
      spilled_q <= '0;
      pushed_q  <= '0;
      first_q   <= 1'b1;
    end else begin
      if (do_push) begin
        depth_q  <= depth_q + D_W'(1);
        pushed_q <= pushed_q + 1'b1;
      end
      if (do_fb_done) begin
        depth_q <= depth_q - D_W'(1);
      end
      if (do_spill) begin
        spilled_q <= spilled_q + D_W'(1);
      end
      if (do_fill_done) begin
        spilled_q <= D_W'(below_idx);
      end
      if (pass_taken_i) begin
        first_q <= 1'b0;
      end
    end
  end

  // Stack map (datapath flops: every entry is written by its push before it is read).
  always_ff @(posedge clk_i) begin
    if (do_push) begin
      map_slot_q[DEPTH_W'(depth_q)]   <= leaf_slot_i;
      map_height_q[DEPTH_W'(depth_q)] <= 4'd0;
      map_start_q[DEPTH_W'(depth_q)]  <= 12'(pushed_q);
    end
    if (do_fb_done) begin
      map_height_q[below_idx] <= left_height + 4'd1;
    end
    if (do_spill) begin
      map_seq_q[spill_idx] <= spill_cnt_q + 8'd1;
    end
    if (do_fill_done) begin
      map_slot_q[below_idx] <= fill_slot_q;
    end
    if (fill_ack_i) begin
      fill_slot_q <= fill_slot_i;
    end
  end

  // The core's spill sequence: spill bursts issued since reset, wrapping (the write DMA counts
  // their BRESPs the same way).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spill_cnt_q <= '0;
    end else if (do_spill) begin
      spill_cnt_q <= spill_cnt_q + 8'd1;
    end
  end

  // Sequence number of a fill. The read DMA releases a spill read while (done - seq) mod 256 is
  // below 128, so an entry spilled 128 or more bursts ago (a deep tree at a small limit: its
  // left subtree waits in the scratch buffer while the right one spills and fills) would be
  // held for ever behind its own number. Its burst is long complete (far fewer than 128 bursts
  // are in flight), so its read carries the current count instead: it waits at most for the
  // bursts still in flight.
  assign fill_seq_o = (((spill_cnt_q - map_seq_q[below_idx]) & 8'h80) != 8'h00) ? spill_cnt_q :
      map_seq_q[below_idx];

  // ---------------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------------
  assign idle_o = state_q == ST_IDLE;
  assign done_o = out_done_i & (state_q == ST_ROOTW) & ~kill_i;
  assign push_o = do_push;
  assign fill_req_o = state_q == ST_FILL;
  assign fill_depth_o = below_idx;
  assign pass_req_o = state_q == ST_PASS;
  assign pass_first_o = first_q;
  assign pass_last_o = pass_last;
  assign left_slot_o = map_slot_q[below_idx];
  assign right_slot_o = map_slot_q[top_idx];
  assign height_o = 8'(left_height) + 8'd1;
  assign index_o = 32'(left_start >> (left_height + 4'd1));
  assign fb_active_o = state_q == ST_FB;
  assign out_start_o = out_start;
  assign out_root_o = out_root;
  assign out_slot_o = out_root ? map_slot_q[0] : map_slot_q[spill_idx];
  assign out_depth_o = spill_idx;

endmodule
