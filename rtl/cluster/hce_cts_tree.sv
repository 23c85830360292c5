// hce_cts_tree: TREE sequencer of a core cluster (top level), on lane 0 or on both lanes.
// Function : evaluates a left-balanced tree (RFC 6962 section 2.1) with a node stack in leaf
//            order. The stack controller (hce_cts_tree_ctl) combines finished sibling entries
//            in passes and folds the stack after the last leaf; a paired job (pair_i at the
//            start: both lanes of a SHA-224/256 core) runs two independent nodes at once, one
//            per lane, each with its own pass channel, message builder (hce_cts_tree_msg) and
//            feedback. Both builders read the one template RAM here; the feedback of either
//            lane is written into its pass's left-child slot and becomes the parent. Entries
//            live in node-stack slots (hce_cts_tree_stack) from a free bitmap here; a push at
//            the on-chip limit first spills the oldest on-chip entry (hce_cts_tree_out); a
//            spilled left child is filled back before its pass (hce_cts_tree_rd, which also
//            prefetches the leaves). One leaf: it goes out on cts_out as root, then done.
// Latency  : a pass is offered 2 cycles after the feedback that makes it possible; a push or a
//            decision takes one cycle. The root pass runs on lane 0.
// Handshake: valid/ready on every channel. seq_cts_ready_o and, outside a lane's feedback,
//            fb_ready_o are always high. cts_ctrl_err_o pulses once per job (ST_STACK_ECC, RAM
//            word address); the job then waits for its kill. A kill (lane 0's) drops the job at
//            once (a burst started is finished); a start (only while idle) in a kill cycle is the
//            next job's. Leaf reads wait until the RAM has been zeroed after reset. As one of
//            two tree contexts (hce_cts_tree_dual) a burst starts only without out_hold_i, and
//            node-stack reads wait while stack_rd_hold_i is high.
module hce_cts_tree
  import hce_pkg::*;
  import hce_cluster_pkg::*;
#(
    parameter int unsigned CORE_ID       = 0,
    parameter int unsigned STACK_ENTRIES = 64,
    parameter int unsigned BANK          = 0,    // node-stack bank: top bit of the word address
    parameter bit          PAIR_EN       = 1'b1  // lane 1's message builder built (paired jobs)
) (
    input  logic                        clk_i,                  // eclk
    input  logic                        rst_ni,                 // async reset, active low
    // Controller
    input  logic                        ctrl_cts_start_i,       // TREE job accepted
    input  logic                        ctrl_cts_pair_i,        // ... on both lanes
    input  hce_cts_job_t                ctrl_cts_job_i,         // its parameters
    input  logic                        ctrl_cts_kill_i,        // job ended: drop it
    input  logic                        ctrl_cts_release_i,     // paired job: give lane 1 up
    input  logic            [      7:0] tree_limit_i,           // EREG_TREE_LIMIT
    output logic            [LANES-1:0] cts_ctrl_pass_valid_o,  // pass offered
    input  logic            [LANES-1:0] ctrl_cts_pass_ready_i,  // pass taken
    output hce_cts_pass_t   [LANES-1:0] cts_ctrl_pass_o,        // pass
    output logic            [LANES-1:0] cts_ctrl_join_o,        // a pass of the lane due
    output logic            [LANES-1:0] cts_ctrl_done_o,        // 0: one-leaf root sent
                                                                // 1: no pass left
    output logic                        cts_ctrl_err_o,         // pulse: stack error
    output hce_status_e                 cts_ctrl_err_status_o,  // its status
    output logic            [     15:0] cts_ctrl_err_detail_o,  // RAM word address
    output logic                        cts_ctrl_idle_o,        // nothing in flight
    // Lane 0 word stream from the sequencer (template, leaves, fills)
    input  logic                        seq_cts_valid_i,        // word offered
    output logic                        seq_cts_ready_o,        // word taken (always)
    input  hce_byte_word_t              seq_cts_word_i,         // word
    // Read commands through lane 0's sequencer
    output logic                        cts_seq_cmd_valid_o,    // command offered
    input  logic                        cts_seq_cmd_ready_i,    // command taken
    output hce_cts_rd_t                 cts_seq_cmd_o,          // command
    // Pass messages to the padding unit, per lane
    output logic            [LANES-1:0] cts_pad_valid_o,        // word offered
    input  logic            [LANES-1:0] cts_pad_ready_i,        // word taken
    output hce_byte_word_t  [LANES-1:0] cts_pad_word_o,         // word
    // Feedback from the squeeze unit, per lane
    input  logic            [LANES-1:0] fb_valid_i,             // word offered
    output logic            [LANES-1:0] fb_ready_o,             // word taken
    input  hce_out_word_t               fb_word_i,              // DATA word
    // Output words (spill bursts, one-leaf root)
    output logic                        cts_out_valid_o,        // word offered
    input  logic                        cts_out_ready_i,        // word taken
    output hce_out_word_t               cts_out_o,              // word
    // Node-stack RAS
    input  hce_ecc_inj_t                stack_inj_i,            // injection request
    output logic                        stack_inj_fired_o,      // injection applied
    output hce_ecc_evt_t                stack_evt_o,            // ECC event of a read
    input  hce_scrub_ctrl_t             stack_scrub_i,          // scrub control
    output logic                        stack_scrub_valid_o,    // scrub: bad word
    output logic            [     15:0] stack_scrub_addr_o,     // its word address
    output logic                        stack_init_done_o,      // node stack zeroed after reset
    input  logic                        stack_rd_hold_i,        // no node-stack read (RAS merge)
    // Output and spill sequence shared with another tree context (tied off when alone)
    input  logic                        out_hold_i,             // another context's burst runs
    input  logic                        spill_ext_i,            // its spill burst starts
    output logic                        out_busy_o,             // a burst of this one runs
    output logic                        out_start_o,            // ... starts (spill or root)
    output logic                        spill_start_o           // a spill burst starts
);

  localparam int unsigned NODE_WORDS = SPILL_BURST_WORDS;
  localparam int unsigned TMPL_WORDS = 32;
  // Leaf reads ahead of the pushes. The read DMA's stream command FIFO (5 deep) holds a fill
  // held for its spill write with this many leaf reads behind it; raise both together.
  localparam int unsigned LEAF_AHEAD = 4;
  localparam int unsigned SLOT_W = $clog2(STACK_ENTRIES);
  localparam int unsigned WIDX_W = $clog2(NODE_WORDS);
  localparam int unsigned RAM_ADDR_W = SLOT_W + WIDX_W;
  localparam int unsigned TIDX_W = $clog2(TMPL_WORDS);
  localparam int unsigned LEAF_W = $clog2(TREE_LEAVES_MAX + 1);
  localparam int unsigned DEPTH_W = 4;  // stack depth index of hce_cts_tree_ctl
  localparam int unsigned LIMIT_W = SLOT_W + 1;
  localparam int unsigned FB_FIFO_W = WORD_W + 1;  // word and its lane

  if (CORE_ID >= MAX_CORES) begin : gen_err_core_id
    $error("hce_cts_tree: CORE_ID must be below MAX_CORES");
  end
  // Slots in use at once: at most 13 live entries, LEAF_AHEAD prefetched leaves and one fill,
  // so 32 slots never run out and the feedback and fill slots never wait.
  if (STACK_ENTRIES < 32 || STACK_ENTRIES > 256 || (1 << SLOT_W) != STACK_ENTRIES)
  begin : gen_err_entries
    $error("hce_cts_tree: STACK_ENTRIES must be a power of two, 32 to 256");
  end
  if (LANES != 2) begin : gen_err_lanes
    $error("hce_cts_tree: two lanes per core");
  end
  if (BANK > 1) begin : gen_err_bank
    $error("hce_cts_tree: BANK must be 0 or 1");
  end
  if (RAM_ADDR_W + 1 > 16) begin : gen_err_bank_addr
    $error("hce_cts_tree: the word address with the bank bit must fit 16 bits");
  end

  // Job registers
  hce_tree_params_t tp;
  logic [JOB_ID_W-1:0] job_id_q;
  logic [7:0] tmpl_len_q;
  logic [7:0] node_len_q;
  logic [7:0] child_off_q;
  logic [7:0] height_off_q;
  logic [7:0] index_off_q;
  logic [LEAF_W-1:0] leaf_count_q;
  logic [ADDR_W-1:0] scratch_q;
  logic [LIMIT_W-1:0] limit_q;
  logic [LIMIT_W-1:0] limit_d;
  logic [DEPTH_W:0] cap_q;
  logic [DEPTH_W:0] cap_d;
  logic [11:0] leaf_last;
  logic [3:0] leaf_pop;
  logic [3:0] leaf_msb;
  // Stack controller
  logic ctl_idle;
  logic ctl_halt;
  logic do_push;
  logic [LANES-1:0] do_pass;
  logic ctl_fill_req;
  logic [DEPTH_W-1:0] fill_depth;
  logic [7:0] fill_seq;
  logic [LANES-1:0] pass_req;
  logic [LANES-1:0] pass_first;
  logic [LANES-1:0] pass_last;
  logic [LANES-1:0][SLOT_W-1:0] left_slot;
  logic [LANES-1:0][SLOT_W-1:0] right_slot;
  logic [LANES-1:0][7:0] node_height;
  logic [LANES-1:0][31:0] node_index;
  logic ctl_end;
  logic [LANES-1:0] fb_done;
  logic ctl_done;
  logic [DEPTH_W-1:0] out_depth;
  logic err_sent_q;
  logic job_q;
  logic job_err;
  // Slot pool
  logic [STACK_ENTRIES-1:0] free_q;
  logic [STACK_ENTRIES-1:0] free_d;
  logic [SLOT_W-1:0] free_first;
  logic free_any;
  logic ctl_alloc;
  logic leaf_alloc_req;
  logic leaf_alloc_gnt;
  // Sub-unit connections
  logic [ADDR_W-1:0] fill_addr;
  logic init_done;
  logic rd_busy;
  logic fill_req;
  logic fill_ack;
  logic fill_done;
  logic tmpl_wr;
  logic [TIDX_W-1:0] tmpl_idx;
  logic [WORD_W-1:0] tmpl_data;
  logic tmpl_done;
  logic a_wr_en;
  logic [RAM_ADDR_W-1:0] a_wr_addr;
  logic [WORD_W-1:0] a_wr_data;
  logic leaf_ready;
  logic [SLOT_W-1:0] leaf_slot;
  logic b_wr_req;
  logic [RAM_ADDR_W-1:0] b_wr_addr;
  logic [WORD_W-1:0] b_wr_data;
  logic b_wr_gnt;
  logic m_rd_req;
  logic [RAM_ADDR_W-1:0] m_rd_addr;
  logic m_rd_gnt;
  logic m_rd_valid;
  logic o_rd_req;
  logic [RAM_ADDR_W-1:0] o_rd_addr;
  logic o_rd_gnt;
  logic o_rd_valid;
  logic [WORD_W-1:0] rd_data;
  logic rd_uncorr;
  logic [15:0] rd_addr;
  logic [15:0] rd_addr_ram;
  hce_ecc_evt_t bank_evt;
  logic [15:0] bank_scrub_addr;
  // Per-lane message builders and their read-port share
  logic [LANES-1:0] msg_busy;
  logic [LANES-1:0] msg_free_valid;
  logic [LANES-1:0][SLOT_W-1:0] msg_free_slot;
  logic [LANES-1:0] msg_err;
  logic [LANES-1:0][15:0] msg_err_addr;
  logic [LANES-1:0] mr_req;
  logic [LANES-1:0][RAM_ADDR_W-1:0] mr_addr;
  logic [LANES-1:0] mr_gnt;
  logic [LANES-1:0] mr_valid;
  logic [LANES-1:0] mt_req;
  logic [LANES-1:0][TIDX_W-1:0] mt_idx;
  logic [LANES-1:0] mt_gnt;
  logic [WORD_W-1:0] mt_data;
  logic m_lane_s1_q;
  logic m_lane_s2_q;
  logic out_start;
  logic out_root;
  logic [SLOT_W-1:0] out_slot;
  logic [ADDR_W-1:0] out_addr;
  logic out_busy;
  logic out_free_valid;
  logic [SLOT_W-1:0] out_free_slot;
  logic out_done;
  logic out_err;
  logic [15:0] out_err_addr;
  // Feedback path
  logic [LANES-1:0] fb_expect_q;
  logic [LANES-1:0][WIDX_W-1:0] fb_in_w_q;
  logic [LANES-1:0][SLOT_W-1:0] fb_slot_q;
  logic [LANES-1:0] fb_take;
  logic fb_lane;
  logic [WIDX_W-1:0] fb_wr_w_q;
  logic fbf_in_valid;
  logic fbf_in_ready;
  logic [FB_FIFO_W-1:0] fbf_in_data;
  logic fbf_out_valid;
  logic fbf_out_ready;
  logic [FB_FIFO_W-1:0] fbf_out_data;
  logic fbf_out_lane;
  logic [1:0] fbf_count;
  logic [WORD_W-1:0] fb_mask;
  logic [WIDX_W-1:0] node_last_w;
  logic [LANES-1:0] fb_done_q;

  assign tp = hce_tree_params_t'(ctrl_cts_job_i.params);
  assign node_last_w = WIDX_W'((node_len_q - 8'd1) >> 3);

  // ---------------------------------------------------------------------------------------------
  // Job registers. The on-chip limit is the smallest non-zero of the descriptor's stack_limit,
  // the core's tree_limit and STACK_ENTRIES, and at least 2.
  // ---------------------------------------------------------------------------------------------
  // The compares are 9 bits wide: a limit of 128 to 255 must not lose bit 7 to the LIMIT_W
  // bits of a 64-entry stack (130 would read as 2). A limit taken is below limit_d, so it fits.
  always_comb begin
    limit_d = LIMIT_W'(STACK_ENTRIES);
    if ((tree_limit_i != 8'd0) && ({1'b0, tree_limit_i} < 9'(limit_d))) begin
      limit_d = LIMIT_W'(tree_limit_i);
    end
    if ((tp.stack_limit != 8'd0) && ({1'b0, tp.stack_limit} < 9'(limit_d))) begin
      limit_d = LIMIT_W'(tp.stack_limit);
    end
    if (limit_d < LIMIT_W'(2)) begin
      limit_d = LIMIT_W'(2);
    end
  end

  // Stack cap: the largest stack of the one-lane evaluation, 1 + the most ones of a leaf index
  // j < n: popcount(n - 1), or (n - 1)'s bit length - 1 when that is more (a popcount and a
  // leading-one position of 12 bits, once per job).
  assign leaf_last = 12'(tp.leaf_count - 16'd1);
  always_comb begin
    leaf_pop = '0;
    leaf_msb = '0;
    for (int unsigned b = 0; b < 12; b++) begin
      leaf_pop = leaf_pop + 4'(leaf_last[b]);
      if (leaf_last[b]) begin
        leaf_msb = 4'(b);
      end
    end
    cap_d = (DEPTH_W + 1)'(leaf_pop) + (DEPTH_W + 1)'(1);
    if (leaf_msb > leaf_pop) begin
      cap_d = (DEPTH_W + 1)'(leaf_msb) + (DEPTH_W + 1)'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (ctrl_cts_start_i) begin
      cap_q        <= cap_d;
      job_id_q     <= ctrl_cts_job_i.job_id;
      tmpl_len_q   <= ctrl_cts_job_i.tmpl_len[7:0];
      node_len_q   <= tp.node_len;
      child_off_q  <= tp.child_off;
      height_off_q <= tp.height_off;
      index_off_q  <= tp.index_off;
      leaf_count_q <= LEAF_W'(tp.leaf_count);
      scratch_q    <= tp.scratch_addr[ADDR_W-1:0];
      limit_q      <= limit_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stack controller
  // ---------------------------------------------------------------------------------------------
  // No new step after an error report.
  assign ctl_halt = job_err | err_sent_q;

  hce_cts_tree_ctl #(
      .STACK_ENTRIES(STACK_ENTRIES)
  ) u_ctl (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (ctrl_cts_start_i),
      .pair_i      (ctrl_cts_pair_i & PAIR_EN),
      .release_i   (ctrl_cts_release_i),
      .kill_i      (ctrl_cts_kill_i),
      .halt_i      (ctl_halt),
      .leaf_count_i(leaf_count_q),
      .limit_i     (limit_q),
      .depth_cap_i (cap_q),
      .idle_o      (ctl_idle),
      .done_o      (ctl_done),
      .tmpl_done_i (tmpl_done),
      .leaf_ready_i(leaf_ready),
      .leaf_slot_i (leaf_slot),
      .push_o      (do_push),
      .fill_req_o  (ctl_fill_req),
      .fill_depth_o(fill_depth),
      .fill_seq_o  (fill_seq),
      .fill_ack_i  (fill_ack),
      .fill_slot_i (free_first),
      .fill_done_i (fill_done),
      .pass_req_o  (pass_req),
      .pass_taken_i(do_pass),
      .pass_first_o(pass_first),
      .pass_last_o (pass_last),
      .left_slot_o (left_slot),
      .right_slot_o(right_slot),
      .height_o    (node_height),
      .index_o     (node_index),
      .end_o       (ctl_end),
      .fb_done_i   (fb_done),
      .out_start_o (out_start),
      .out_root_o  (out_root),
      .out_slot_o  (out_slot),
      .out_depth_o (out_depth),
      .out_busy_i  (out_busy | out_hold_i),
      .out_done_i  (out_done),
      .spill_ext_i (spill_ext_i)
  );

  assign out_busy_o    = out_busy;
  assign out_start_o   = out_start;
  assign spill_start_o = out_start & ~out_root;

  // ---------------------------------------------------------------------------------------------
  // Pass descriptors. Each lane's first pass restores the midstate into its own half of the
  // core (the midstate store is per half); every later pass, SHA-2 or Keccak, starts from it.
  // ---------------------------------------------------------------------------------------------
  for (genvar l = 0; l < LANES; l++) begin : gen_pass
    always_comb begin
      cts_ctrl_pass_o[l]          = '0;
      cts_ctrl_pass_o[l].init     = pass_first[l] ? PASS_INIT_RESTORE : PASS_INIT_MID;
      cts_ctrl_pass_o[l].last     = pass_last[l];
      cts_ctrl_pass_o[l].fb_bytes = node_len_q;
      cts_ctrl_pass_o[l].msg_len  = 16'(tmpl_len_q);
    end

    // The lane's previous message has left (its feedback came back) before a pass is offered.
    assign cts_ctrl_pass_valid_o[l] = pass_req[l] & ~msg_busy[l];
    assign do_pass[l] = cts_ctrl_pass_valid_o[l] & ctrl_cts_pass_ready_i[l];
  end

  // A lane's next pass is due while one is offered, its feedback is expected or being written,
  // or in the cycle after (the decision): the issue unit then holds the other lane's block
  // for it. Once the lane has no pass in sight, the other lane's blocks go alone.
  assign cts_ctrl_join_o = (pass_req | fb_expect_q | fb_done_q |
      (fbf_out_valid ? (LANES'(1) << fbf_out_lane) : '0)) & {LANES{job_q}};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fb_done_q <= '0;
    end else begin
      fb_done_q <= fb_done;
    end
  end

  assign cts_ctrl_done_o = {ctl_end, ctl_done};

  // ---------------------------------------------------------------------------------------------
  // Slot pool: free bitmap, lowest free slot first. The stack controller's fill slot wins
  // over a leaf reservation in the same cycle.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    free_first = '0;
    for (int i = STACK_ENTRIES - 1; i >= 0; i--) begin
      if (free_q[i]) begin
        free_first = SLOT_W'(i);
      end
    end
  end

  assign free_any       = free_q != '0;
  assign fill_req       = ctl_fill_req & free_any;
  assign ctl_alloc      = fill_ack;
  assign leaf_alloc_gnt = leaf_alloc_req & free_any & ~ctl_alloc;

  always_comb begin
    free_d = free_q;
    for (int unsigned l = 0; l < LANES; l++) begin
      if (msg_free_valid[l]) begin
        free_d[msg_free_slot[l]] = 1'b1;
      end
    end
    if (out_free_valid) begin
      free_d[out_free_slot] = 1'b1;
    end
    if (ctl_alloc || leaf_alloc_gnt) begin
      free_d[free_first] = 1'b0;
    end
    if (ctrl_cts_start_i) begin
      free_d = '1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
    end else begin
      free_q <= free_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Leaf and fill reads, word routing
  // ---------------------------------------------------------------------------------------------
  hce_cts_tree_rd #(
      .STACK_ENTRIES(STACK_ENTRIES),
      .NODE_WORDS   (NODE_WORDS),
      .TMPL_WORDS   (TMPL_WORDS),
      .LEAF_AHEAD   (LEAF_AHEAD)
  ) u_rd (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (ctrl_cts_start_i),
      .kill_i      (ctrl_cts_kill_i),
      .en_i        (init_done),
      .src_addr_i  (ctrl_cts_job_i.src_addr),
      .node_len_i  (node_len_q),
      .leaf_count_i(leaf_count_q),
      .busy_o      (rd_busy),
      .alloc_req_o (leaf_alloc_req),
      .alloc_gnt_i (leaf_alloc_gnt),
      .alloc_slot_i(free_first),
      .fill_req_i  (fill_req),
      .fill_addr_i (fill_addr),
      .fill_seq_i  (fill_seq),
      .fill_slot_i (free_first),
      .fill_ack_o  (fill_ack),
      .fill_done_o (fill_done),
      .cmd_valid_o (cts_seq_cmd_valid_o),
      .cmd_ready_i (cts_seq_cmd_ready_i),
      .cmd_o       (cts_seq_cmd_o),
      .seq_valid_i (seq_cts_valid_i),
      .seq_word_i  (seq_cts_word_i),
      .tmpl_wr_o   (tmpl_wr),
      .tmpl_idx_o  (tmpl_idx),
      .tmpl_data_o (tmpl_data),
      .tmpl_done_o (tmpl_done),
      .wr_en_o     (a_wr_en),
      .wr_addr_o   (a_wr_addr),
      .wr_data_o   (a_wr_data),
      .leaf_ready_o(leaf_ready),
      .leaf_slot_o (leaf_slot),
      .leaf_pop_i  (do_push)
  );

  // A spilled entry at depth d sits at scratch_addr + 64 d.
  assign fill_addr = scratch_q + ADDR_W'({fill_depth, 6'b00_0000});
  assign seq_cts_ready_o = 1'b1;

  // ---------------------------------------------------------------------------------------------
  // Template RAM (TMPL_WORDS x 64, behind the RAM wrapper): written before any pass of the job
  // starts, read by both lanes' builders one word ahead of their merge, lane 0 first. A word
  // is never read in the cycle it is written (a pass waits for the whole template).
  // ---------------------------------------------------------------------------------------------
  assign mt_gnt = {mt_req[1] & ~mt_req[0], mt_req[0]};

  hce_tech_ram_2p #(
      .WIDTH(WORD_W),
      .DEPTH(TMPL_WORDS)
  ) u_tmpl_ram (
      .clk_i    (clk_i),
      .wr_en_i  (tmpl_wr),
      .wr_addr_i(tmpl_idx),
      .wr_data_i(tmpl_data),
      .rd_en_i  (mt_req != '0),
      .rd_addr_i(mt_req[0] ? mt_idx[0] : mt_idx[1]),
      .rd_data_o(mt_data)
  );

  // ---------------------------------------------------------------------------------------------
  // Feedback: each lane's node_len bytes into the left child's slot of its pass (its reads are
  // done: the core cannot finish before the last message word). The squeeze unit sends one
  // command's words at a time, so one FIFO with the lane of each word serves both lanes.
  // ---------------------------------------------------------------------------------------------
  assign fb_lane = fb_valid_i[1] & fb_expect_q[1];

  always_comb begin
    for (int b = 0; b < WORD_BYTES; b++) begin
      fb_mask[8*b+:8] = (4'(b) < fb_word_i.nbytes) ? 8'hFF : 8'h00;
    end
  end

  assign fb_take      = fb_valid_i & fb_expect_q & {LANES{fbf_in_ready}};
  // Offered to the FIFO only with room (its ready is a flop): the squeeze drops a killed
  // lane's word, which must not leave a FIFO offer behind.
  assign fbf_in_valid = ((fb_valid_i & fb_expect_q) != '0) & fbf_in_ready;
  assign fbf_in_data  = {fb_lane, fb_word_i.data & fb_mask};
  for (genvar l = 0; l < LANES; l++) begin : gen_fb_ready
    assign fb_ready_o[l] = fb_expect_q[l] ? fbf_in_ready : 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fb_expect_q <= '0;
      fb_in_w_q   <= '0;
    end else begin
      for (int unsigned l = 0; l < LANES; l++) begin
        if (ctrl_cts_kill_i) begin
          fb_expect_q[l] <= 1'b0;
        end else if (do_pass[l] && !pass_last[l]) begin
          fb_expect_q[l] <= 1'b1;
          fb_in_w_q[l]   <= '0;
        end else if (fb_take[l]) begin
          fb_in_w_q[l] <= fb_in_w_q[l] + 1'b1;
          if (fb_in_w_q[l] == node_last_w) begin
            fb_expect_q[l] <= 1'b0;
          end
        end
      end
    end
  end

  hce_sync_fifo #(
      .WIDTH(FB_FIFO_W),
      .DEPTH(2)
  ) u_fb_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (fbf_in_valid),
      .in_ready_o (fbf_in_ready),
      .in_data_i  (fbf_in_data),
      .out_valid_o(fbf_out_valid),
      .out_ready_i(fbf_out_ready),
      .out_data_o (fbf_out_data),
      .count_o    (fbf_count)
  );

  // Words left over from a killed job drain without a write.
  assign fbf_out_lane  = fbf_out_data[WORD_W];
  assign fbf_out_ready = b_wr_gnt | ~job_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fb_wr_w_q <= '0;
    end else if (ctrl_cts_start_i) begin
      fb_wr_w_q <= '0;
    end else if (b_wr_gnt) begin
      fb_wr_w_q <= (fb_wr_w_q == node_last_w) ? '0 : (fb_wr_w_q + 1'b1);
    end
  end

  // The left child's slot takes the parent (datapath flops, loaded with each pass).
  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < LANES; l++) begin
      if (do_pass[l]) begin
        fb_slot_q[l] <= left_slot[l];
      end
    end
  end

  assign b_wr_req  = fbf_out_valid & job_q;
  assign b_wr_addr = {fb_slot_q[fbf_out_lane], fb_wr_w_q};
  assign b_wr_data = fbf_out_data[WORD_W-1:0];
  // The last feedback word of a lane's pass is written this cycle.
  assign fb_done   = (b_wr_gnt && (fb_wr_w_q == node_last_w)) ? (LANES'(1) << fbf_out_lane) : '0;

  // ---------------------------------------------------------------------------------------------
  // Node stack
  // ---------------------------------------------------------------------------------------------
  hce_cts_tree_stack #(
      .STACK_ENTRIES(STACK_ENTRIES),
      .NODE_WORDS   (NODE_WORDS)
  ) u_stack (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .a_wr_en_i    (a_wr_en),
      .a_wr_addr_i  (a_wr_addr),
      .a_wr_data_i  (a_wr_data),
      .b_wr_req_i   (b_wr_req),
      .b_wr_addr_i  (b_wr_addr),
      .b_wr_data_i  (b_wr_data),
      .b_wr_gnt_o   (b_wr_gnt),
      .m_rd_req_i   (m_rd_req),
      .m_rd_addr_i  (m_rd_addr),
      .m_rd_gnt_o   (m_rd_gnt),
      .o_rd_req_i   (o_rd_req),
      .o_rd_addr_i  (o_rd_addr),
      .o_rd_gnt_o   (o_rd_gnt),
      .rd_hold_i    (stack_rd_hold_i),
      .m_rd_valid_o (m_rd_valid),
      .o_rd_valid_o (o_rd_valid),
      .rd_data_o    (rd_data),
      .rd_uncorr_o  (rd_uncorr),
      .rd_addr_o    (rd_addr_ram),
      .init_done_o  (init_done),
      .inj_i        (stack_inj_i),
      .inj_fired_o  (stack_inj_fired_o),
      .evt_o        (bank_evt),
      .scrub_i      (stack_scrub_i),
      .slot_live_i  (~free_q & {STACK_ENTRIES{job_q}}),
      .scrub_valid_o(stack_scrub_valid_o),
      .scrub_addr_o (bank_scrub_addr)
  );

  // Word addresses as seen outside: {bank, slot, word}.
  localparam logic [15:0] BANK_BASE = 16'(BANK) << RAM_ADDR_W;

  assign rd_addr            = rd_addr_ram | BANK_BASE;
  assign stack_scrub_addr_o = bank_scrub_addr | BANK_BASE;
  always_comb begin
    stack_evt_o      = bank_evt;
    stack_evt_o.addr = bank_evt.addr | BANK_BASE;
  end

  // ---------------------------------------------------------------------------------------------
  // Pass messages, one builder per lane. The message read port goes to lane 0 first; the
  // result comes back 2 cycles after the grant to the lane that was granted.
  // ---------------------------------------------------------------------------------------------
  assign m_rd_req  = mr_req != '0;
  assign m_rd_addr = mr_req[0] ? mr_addr[0] : mr_addr[1];
  assign mr_gnt    = {mr_req[1] & ~mr_req[0] & m_rd_gnt, mr_req[0] & m_rd_gnt};
  assign mr_valid  = m_rd_valid ? {m_lane_s2_q, ~m_lane_s2_q} : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_lane_s1_q <= 1'b0;
      m_lane_s2_q <= 1'b0;
    end else begin
      m_lane_s1_q <= mr_gnt[1];
      m_lane_s2_q <= m_lane_s1_q;
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : gen_msg
    if ((l == 0) || PAIR_EN) begin : gen_builder
      hce_cts_tree_msg #(
          .STACK_ENTRIES(STACK_ENTRIES),
          .NODE_WORDS   (NODE_WORDS),
          .TMPL_WORDS   (TMPL_WORDS)
      ) u_msg (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .tmpl_len_i  (tmpl_len_q),
          .child_off_i (child_off_q),
          .height_off_i(height_off_q),
          .index_off_i (index_off_q),
          .node_len_i  (node_len_q),
          .tmpl_req_o  (mt_req[l]),
          .tmpl_idx_o  (mt_idx[l]),
          .tmpl_gnt_i  (mt_gnt[l]),
          .tmpl_data_i (mt_data),
          .start_i     (do_pass[l]),
          .left_slot_i (left_slot[l]),
          .right_slot_i(right_slot[l]),
          .height_i    (node_height[l]),
          .index_i     (node_index[l]),
          .kill_i      (ctrl_cts_kill_i),
          .busy_o      (msg_busy[l]),
          .rd_req_o    (mr_req[l]),
          .rd_addr_o   (mr_addr[l]),
          .rd_gnt_i    (mr_gnt[l]),
          .rd_valid_i  (mr_valid[l]),
          .rd_data_i   (rd_data),
          .rd_uncorr_i (rd_uncorr),
          .rd_addr_i   (rd_addr),
          .free_valid_o(msg_free_valid[l]),
          .free_slot_o (msg_free_slot[l]),
          .pad_valid_o (cts_pad_valid_o[l]),
          .pad_ready_i (cts_pad_ready_i[l]),
          .pad_word_o  (cts_pad_word_o[l]),
          .err_o       (msg_err[l]),
          .err_addr_o  (msg_err_addr[l])
      );
    end else begin : gen_no_builder
      // A context that is never paired has no lane-1 pass (pair_i is masked above).
      logic unused_lane;
      assign unused_lane = ^{cts_pad_ready_i[l], right_slot[l], node_height[l], node_index[l],
          mr_valid[l], mt_gnt[l]};
      assign mt_req[l] = 1'b0;
      assign mt_idx[l] = '0;
      assign msg_busy[l] = 1'b0;
      assign mr_req[l] = 1'b0;
      assign mr_addr[l] = '0;
      assign msg_free_valid[l] = 1'b0;
      assign msg_free_slot[l] = '0;
      assign cts_pad_valid_o[l] = 1'b0;
      assign cts_pad_word_o[l] = '0;
      assign msg_err[l] = 1'b0;
      assign msg_err_addr[l] = '0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Output bursts
  // ---------------------------------------------------------------------------------------------
  assign out_addr = scratch_q + ADDR_W'({out_depth, 6'b00_0000});

  hce_cts_tree_out #(
      .CORE_ID      (CORE_ID),
      .STACK_ENTRIES(STACK_ENTRIES),
      .NODE_WORDS   (NODE_WORDS)
  ) u_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .job_id_i    (job_id_q),
      .node_len_i  (node_len_q),
      .start_i     (out_start),
      .root_i      (out_root),
      .slot_i      (out_slot),
      .addr_i      (out_addr),
      .busy_o      (out_busy),
      .rd_req_o    (o_rd_req),
      .rd_addr_o   (o_rd_addr),
      .rd_gnt_i    (o_rd_gnt),
      .rd_valid_i  (o_rd_valid),
      .rd_data_i   (rd_data),
      .rd_uncorr_i (rd_uncorr),
      .rd_addr_i   (rd_addr),
      .free_valid_o(out_free_valid),
      .free_slot_o (out_free_slot),
      .out_valid_o (cts_out_valid_o),
      .out_ready_i (cts_out_ready_i),
      .out_o       (cts_out_o),
      .done_o      (out_done),
      .err_o       (out_err),
      .err_addr_o  (out_err_addr)
  );

  // ---------------------------------------------------------------------------------------------
  // Errors and idle
  // ---------------------------------------------------------------------------------------------
  // A job is open from its start to its kill: the last pass's message may still be read after
  // the stack controller went idle, and its error is reported too. Of two reports in one
  // cycle, lane 0's builder wins, then lane 1's, then the output burst.
  assign job_err = ((msg_err != '0) | out_err) & ~err_sent_q & job_q & ~ctrl_cts_kill_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_sent_q <= 1'b0;
      job_q      <= 1'b0;
    end else if (ctrl_cts_start_i) begin
      err_sent_q <= 1'b0;
      job_q      <= 1'b1;
    end else if (ctrl_cts_kill_i) begin
      job_q <= 1'b0;
    end else if (job_err) begin
      err_sent_q <= 1'b1;
    end
  end

  assign cts_ctrl_err_o = job_err;
  assign cts_ctrl_err_status_o = ST_STACK_ECC;
  assign cts_ctrl_err_detail_o = msg_err[0] ? msg_err_addr[0] : msg_err[1] ? msg_err_addr[1] :
      out_err_addr;

  assign stack_init_done_o = init_done;

  assign cts_ctrl_idle_o = ctl_idle & (msg_busy == '0) & ~out_busy & ~rd_busy &
      (fbf_count == '0) & (fb_expect_q == '0);

endmodule
