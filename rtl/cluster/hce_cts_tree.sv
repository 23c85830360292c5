// hce_cts_tree: TREE sequencer of lane 0 of a core cluster (top level).
// Function : evaluates a left-balanced tree (RFC 6962 section 2.1) with a node stack in leaf
//            order: push a leaf; while the two top entries have equal heights, combine them
//            in a pass; after the last leaf, fold the stack from the top. Each pass is
//            offered to the controller; its message (template with the children, height and
//            index) comes from hce_cts_tree_msg, its feedback (node_len bytes) is written into
//            the left child's slot and becomes the parent. Entries live in node-stack slots
//            (hce_cts_tree_stack) found through the stack controller's map per stack depth
//            (hce_cts_tree_ctl); slots come from a free bitmap here. A push at the on-chip
//            limit first spills the oldest on-chip entry (hce_cts_tree_out); a spilled left
//            child is filled back by a spill read before its pass (hce_cts_tree_rd, which also
//            prefetches the leaves). One leaf: it goes out on cts_out as root, then done.
// Latency  : a pass is offered 2 cycles after its last feedback word is taken (write, then
//            the stack decision); a leaf push takes one cycle.
// Handshake: valid/ready on every channel; pass_valid rises only once the previous pass's
//            feedback is written. seq_cts_ready_o and, outside a pass's feedback, fb_ready_o
//            are always high. cts_ctrl_err_o pulses once per job (ST_STACK_ECC, RAM word
//            address); the job then waits for its kill. A kill drops the job at once (a burst
//            started is finished); a start (only while idle) in a kill cycle is the next job's.
//            Leaf reads wait until the RAM has been zeroed after reset.
module hce_cts_tree
  import hce_pkg::*;
  import hce_cluster_pkg::*;
#(
    parameter int unsigned CORE_ID       = 0,
    parameter int unsigned STACK_ENTRIES = 64
) (
    input  logic                   clk_i,                  // eclk
    input  logic                   rst_ni,                 // async reset, active low
    // Controller
    input  logic                   ctrl_cts_start_i,       // TREE job accepted
    input  hce_cts_job_t           ctrl_cts_job_i,         // its parameters
    input  logic                   ctrl_cts_kill_i,        // job ended: drop it
    input  logic            [ 7:0] tree_limit_i,           // EREG_TREE_LIMIT of the core
    output logic                   cts_ctrl_pass_valid_o,  // pass offered
    input  logic                   ctrl_cts_pass_ready_i,  // pass taken
    output hce_cts_pass_t          cts_ctrl_pass_o,        // pass
    output logic                   cts_ctrl_done_o,        // pulse: one-leaf root sent
    output logic                   cts_ctrl_err_o,         // pulse: stack error
    output hce_status_e            cts_ctrl_err_status_o,  // its status
    output logic            [15:0] cts_ctrl_err_detail_o,  // its detail (RAM word address)
    output logic                   cts_ctrl_idle_o,        // nothing of a job in flight
    // Lane word stream from the sequencer (template, leaves, fills)
    input  logic                   seq_cts_valid_i,        // word offered
    output logic                   seq_cts_ready_o,        // word taken (always)
    input  hce_byte_word_t         seq_cts_word_i,         // word
    // Read commands through the sequencer
    output logic                   cts_seq_cmd_valid_o,    // command offered
    input  logic                   cts_seq_cmd_ready_i,    // command taken
    output hce_cts_rd_t            cts_seq_cmd_o,          // command
    // Pass message to the padding unit
    output logic                   cts_pad_valid_o,        // word offered
    input  logic                   cts_pad_ready_i,        // word taken
    output hce_byte_word_t         cts_pad_word_o,         // word
    // Feedback from the squeeze unit
    input  logic                   fb_valid_i,             // word offered
    output logic                   fb_ready_o,             // word taken
    input  hce_out_word_t          fb_word_i,              // DATA word
    // Output words (spill bursts, one-leaf root)
    output logic                   cts_out_valid_o,        // word offered
    input  logic                   cts_out_ready_i,        // word taken
    output hce_out_word_t          cts_out_o,              // word
    // Node-stack RAS
    input  hce_ecc_inj_t           stack_inj_i,            // injection request
    output logic                   stack_inj_fired_o,      // injection applied
    output hce_ecc_evt_t           stack_evt_o,            // ECC event of a read
    input  hce_scrub_ctrl_t        stack_scrub_i,          // scrub control
    output logic                   stack_scrub_valid_o,    // scrub: uncorrectable word
    output logic            [15:0] stack_scrub_addr_o      // its word address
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
  localparam int unsigned FB_FIFO_W = WORD_W;

  if (CORE_ID >= MAX_CORES) begin : gen_err_core_id
    $error("hce_cts_tree: CORE_ID must be below MAX_CORES");
  end
  // Slots in use at once: at most 13 live entries, LEAF_AHEAD prefetched leaves and one fill,
  // so 32 slots never run out and the feedback and fill slots never wait.
  if (STACK_ENTRIES < 32 || STACK_ENTRIES > 256 || (1 << SLOT_W) != STACK_ENTRIES)
  begin : gen_err_entries
    $error("hce_cts_tree: STACK_ENTRIES must be a power of two, 32 to 256");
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
  // Stack controller
  logic ctl_idle;
  logic ctl_halt;
  logic do_push;
  logic do_pass;
  logic ctl_fill_req;
  logic [DEPTH_W-1:0] fill_depth;
  logic [7:0] fill_seq;
  logic pass_req;
  logic pass_first;
  logic pass_last;
  logic [SLOT_W-1:0] left_slot;
  logic [SLOT_W-1:0] right_slot;
  logic [7:0] node_height;
  logic [31:0] node_index;
  logic fb_active;
  logic fb_done;
  logic [DEPTH_W-1:0] out_depth;
  logic [SLOT_W-1:0] fb_slot_q;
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
  logic msg_busy;
  logic msg_free_valid;
  logic [SLOT_W-1:0] msg_free_slot;
  logic msg_err;
  logic [15:0] msg_err_addr;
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
  logic fb_expect_q;
  logic [WIDX_W-1:0] fb_in_w_q;
  logic [WIDX_W-1:0] fb_wr_w_q;
  logic fbf_in_valid;
  logic fbf_in_ready;
  logic [FB_FIFO_W-1:0] fbf_in_data;
  logic fbf_out_valid;
  logic [FB_FIFO_W-1:0] fbf_out_data;
  logic [1:0] fbf_count;
  logic [WORD_W-1:0] fb_mask;
  logic [WIDX_W-1:0] node_last_w;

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

  always_ff @(posedge clk_i) begin
    if (ctrl_cts_start_i) begin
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
  // The last feedback word of the pass is written this cycle.
  assign fb_done  = b_wr_gnt & (fb_wr_w_q == node_last_w);

  hce_cts_tree_ctl #(
      .STACK_ENTRIES(STACK_ENTRIES)
  ) u_ctl (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (ctrl_cts_start_i),
      .kill_i      (ctrl_cts_kill_i),
      .halt_i      (ctl_halt),
      .leaf_count_i(leaf_count_q),
      .limit_i     (limit_q),
      .idle_o      (ctl_idle),
      .done_o      (cts_ctrl_done_o),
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
      .fb_active_o (fb_active),
      .fb_done_i   (fb_done),
      .out_start_o (out_start),
      .out_root_o  (out_root),
      .out_slot_o  (out_slot),
      .out_depth_o (out_depth),
      .out_busy_i  (out_busy),
      .out_done_i  (out_done)
  );

  // ---------------------------------------------------------------------------------------------
  // Pass descriptor
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    cts_ctrl_pass_o          = '0;
    cts_ctrl_pass_o.init     = pass_first ? PASS_INIT_RESTORE : PASS_INIT_MID;
    cts_ctrl_pass_o.last     = pass_last;
    cts_ctrl_pass_o.fb_bytes = node_len_q;
    cts_ctrl_pass_o.msg_len  = 16'(tmpl_len_q);
  end

  // The previous message has left (its feedback came back) before a pass is offered.
  assign cts_ctrl_pass_valid_o = pass_req & ~msg_busy;
  assign do_pass = cts_ctrl_pass_valid_o & ctrl_cts_pass_ready_i;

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
    if (msg_free_valid) begin
      free_d[msg_free_slot] = 1'b1;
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
  // Feedback: the pass's node_len bytes into the left child's slot (its reads are done: the
  // core cannot finish before the last message word)
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int b = 0; b < WORD_BYTES; b++) begin
      fb_mask[8*b+:8] = (4'(b) < fb_word_i.nbytes) ? 8'hFF : 8'h00;
    end
  end

  assign fbf_in_valid = fb_valid_i & fb_expect_q;
  assign fbf_in_data  = fb_word_i.data & fb_mask;
  assign fb_ready_o   = fb_expect_q ? fbf_in_ready : 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fb_expect_q <= 1'b0;
      fb_in_w_q   <= '0;
      fb_wr_w_q   <= '0;
    end else if (ctrl_cts_kill_i) begin
      fb_expect_q <= 1'b0;
    end else begin
      if (do_pass && !pass_last) begin
        fb_expect_q <= 1'b1;
        fb_in_w_q   <= '0;
        fb_wr_w_q   <= '0;
      end else if (fbf_in_valid && fbf_in_ready) begin
        fb_in_w_q <= fb_in_w_q + 1'b1;
        if (fb_in_w_q == node_last_w) begin
          fb_expect_q <= 1'b0;
        end
      end
      if (b_wr_gnt) begin
        fb_wr_w_q <= fb_wr_w_q + 1'b1;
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
      .out_ready_i(b_wr_gnt | ~fb_active),
      .out_data_o (fbf_out_data),
      .count_o    (fbf_count)
  );

  // The left child's slot takes the parent (datapath flop, loaded with each pass).
  always_ff @(posedge clk_i) begin
    if (do_pass) begin
      fb_slot_q <= left_slot;
    end
  end

  assign b_wr_req  = fbf_out_valid & fb_active;
  assign b_wr_addr = {fb_slot_q, fb_wr_w_q};
  assign b_wr_data = fbf_out_data;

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
      .m_rd_valid_o (m_rd_valid),
      .o_rd_valid_o (o_rd_valid),
      .rd_data_o    (rd_data),
      .rd_uncorr_o  (rd_uncorr),
      .rd_addr_o    (rd_addr),
      .init_done_o  (init_done),
      .inj_i        (stack_inj_i),
      .inj_fired_o  (stack_inj_fired_o),
      .evt_o        (stack_evt_o),
      .scrub_i      (stack_scrub_i),
      .slot_live_i  (~free_q & {STACK_ENTRIES{job_q}}),
      .scrub_valid_o(stack_scrub_valid_o),
      .scrub_addr_o (stack_scrub_addr_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Pass message
  // ---------------------------------------------------------------------------------------------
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
      .tmpl_wr_i   (tmpl_wr),
      .tmpl_idx_i  (tmpl_idx),
      .tmpl_data_i (tmpl_data),
      .start_i     (do_pass),
      .left_slot_i (left_slot),
      .right_slot_i(right_slot),
      .height_i    (node_height),
      .index_i     (node_index),
      .kill_i      (ctrl_cts_kill_i),
      .busy_o      (msg_busy),
      .rd_req_o    (m_rd_req),
      .rd_addr_o   (m_rd_addr),
      .rd_gnt_i    (m_rd_gnt),
      .rd_valid_i  (m_rd_valid),
      .rd_data_i   (rd_data),
      .rd_uncorr_i (rd_uncorr),
      .rd_addr_i   (rd_addr),
      .free_valid_o(msg_free_valid),
      .free_slot_o (msg_free_slot),
      .pad_valid_o (cts_pad_valid_o),
      .pad_ready_i (cts_pad_ready_i),
      .pad_word_o  (cts_pad_word_o),
      .err_o       (msg_err),
      .err_addr_o  (msg_err_addr)
  );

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
  // the stack controller went idle, and its error is reported too.
  assign job_err = (msg_err | out_err) & ~err_sent_q & job_q & ~ctrl_cts_kill_i;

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
  assign cts_ctrl_err_detail_o = msg_err ? msg_err_addr : out_err_addr;

  assign cts_ctrl_idle_o = ctl_idle & ~msg_busy & ~out_busy & ~rd_busy & (fbf_count == '0);

endmodule
