// hce_cluster_cts: chain and tree sequencers of one core cluster and their lane channels.
// Function : a chain sequencer per lane (CHAIN, HMAC outer message; CHAIN templates stream
//            through, so the buffer holds only the HMAC inner digest: 64 bytes on lane 0, 32 on
//            lane 1, which runs SHA-224/256 only) and
//            the tree sequencer on lane 0 and, for a paired TREE job, on lane 1 too; each
//            lane's controller channels (pass descriptors, join, done, error, idle), template
//            and feedback words and padding message go to the one of its job (ctrl_cts_tree_i;
//            a start by the accepted job's op), and the chain sequencers' block-buffer patch
//            ports to the core. A paired TREE job starts on both lanes in one cycle: lane 1's
//            start bit is the pair flag. Lane 0 owns the job (kill, error, idle, read
//            commands, output words); lane 1 has pass, message and feedback channels only.
//            With TREE_JOBS = 2 (hce_cts_tree_dual) lane 1 also runs a tree of its own on
//            tree context 1 (start, kill, reads, error, idle and done of lane 1).
// Latency  : none added (selects only); see hce_cts_chain and hce_cts_tree.
// Handshake: valid/ready as in the units; a lane's unselected unit sees no valid and no ready.
module hce_cluster_cts
  import hce_pkg::*;
  import hce_cluster_pkg::*;
#(
    parameter int unsigned CORE_ID       = 0,
    parameter int unsigned STACK_ENTRIES = 64,
    parameter int unsigned TREE_JOBS     = 1    // tree contexts: 1, or 2 (one per lane)
) (
    input  logic                              clk_i,                  // eclk
    input  logic                              rst_ni,                 // eclk reset, low
    // Controller
    input  logic            [LANES-1:0]       ctrl_cts_start_i,       // job accepted
    input  hce_cts_job_t                      ctrl_cts_job_i,         // ... its fields
    input  logic            [LANES-1:0]       ctrl_cts_kill_i,        // lane's job ended
    input  logic            [LANES-1:0]       ctrl_cts_tree_i,        // lane runs TREE
    output logic            [LANES-1:0]       cts_ctrl_pass_valid_o,  // pass offered
    input  logic            [LANES-1:0]       ctrl_cts_pass_ready_i,  // pass taken
    output hce_cts_pass_t   [LANES-1:0]       cts_ctrl_pass_o,        // pass
    output logic            [LANES-1:0]       cts_ctrl_join_o,        // pass due (lockstep)
    output logic            [LANES-1:0]       cts_ctrl_done_o,        // one-leaf root sent
    output logic            [LANES-1:0]       cts_ctrl_err_o,         // sequencer error
    output hce_status_e     [LANES-1:0]       cts_ctrl_err_status_o,  // ... status
    output logic            [LANES-1:0][15:0] cts_ctrl_err_detail_o,  // ... detail
    output logic            [LANES-1:0]       cts_ctrl_idle_o,        // nothing in flight
    // Sequencer: template and leaf words, tree read commands, padding message words
    input  logic            [LANES-1:0]       seq_cts_valid_i,        // word offered
    output logic            [LANES-1:0]       seq_cts_ready_o,        // word taken
    input  hce_byte_word_t  [LANES-1:0]       seq_cts_word_i,         // word
    output logic            [LANES-1:0]       cts_seq_cmd_valid_o,    // read offered
    input  logic            [LANES-1:0]       cts_seq_cmd_ready_i,    // read taken
    output hce_cts_rd_t     [LANES-1:0]       cts_seq_cmd_o,          // read
    // Pass messages to the padding unit's message select
    output logic            [LANES-1:0]       cts_pad_valid_o,        // word offered
    input  logic            [LANES-1:0]       cts_pad_ready_i,        // word taken
    output hce_byte_word_t  [LANES-1:0]       cts_pad_word_o,         // word
    // Squeeze feedback words (routed per lane by the output mux)
    input  logic            [LANES-1:0]       fb_cts_valid_i,         // word offered
    output logic            [LANES-1:0]       cts_fb_ready_o,         // word taken
    input  hce_out_word_t                     fb_word_i,              // word
    // Tree sequencer output words (spill bursts, one-leaf root) to the output mux
    output logic                              cts_out_valid_o,        // word offered
    input  logic                              cts_out_ready_i,        // word taken
    output hce_out_word_t                     cts_out_o,              // word
    // Block-buffer patches of the chain sequencers to the core
    output hce_bb_patch_t   [LANES-1:0]       cts_core_patch_o,       // per lane
    // Tree configuration and node-stack RAS points
    input  logic            [      7:0]       tree_limit_i,           // node-stack limit
    input  hce_ecc_inj_t                      stack_inj_i,            // injection
    output logic                              stack_inj_fired_o,      // ... applied
    output hce_ecc_evt_t                      stack_evt_o,            // ECC event
    input  hce_scrub_ctrl_t                   stack_scrub_i,          // scrub control
    output logic                              stack_scrub_valid_o,    // scrub: uncorr.
    output logic            [     15:0]       stack_scrub_addr_o,     // ... word address
    output logic                              stack_init_done_o       // node stack zeroed
);

  logic           [LANES-1:0]       tree_sel;
  logic           [LANES-1:0]       ch_start;
  logic           [LANES-1:0]       ch_kill;
  logic           [LANES-1:0]       ch_seq_valid;
  logic           [LANES-1:0]       ch_seq_ready;
  logic           [LANES-1:0]       ch_pass_valid;
  logic           [LANES-1:0]       ch_pass_ready;
  hce_cts_pass_t  [LANES-1:0]       ch_pass;
  logic           [LANES-1:0]       ch_pad_valid;
  logic           [LANES-1:0]       ch_pad_ready;
  hce_byte_word_t [LANES-1:0]       ch_pad_word;
  logic           [LANES-1:0]       ch_fb_valid;
  logic           [LANES-1:0]       ch_fb_ready;
  logic           [LANES-1:0]       ch_idle;
  logic                             tr_start;
  logic                             tr_pair;
  logic                             tr_kill;
  logic                             tr_seq_valid;
  logic           [LANES-1:0]       tr_seq_ready;
  logic           [LANES-1:0]       tr_pass_valid;
  logic           [LANES-1:0]       tr_pass_ready;
  hce_cts_pass_t  [LANES-1:0]       tr_pass;
  logic           [LANES-1:0]       tr_join;
  logic           [LANES-1:0]       tr_done;
  logic           [LANES-1:0]       tr_err;
  hce_status_e    [LANES-1:0]       tr_err_status;
  logic           [LANES-1:0][15:0] tr_err_detail;
  logic           [LANES-1:0]       tr_idle;
  logic           [LANES-1:0]       tr_pad_valid;
  logic           [LANES-1:0]       tr_pad_ready;
  hce_byte_word_t [LANES-1:0]       tr_pad_word;
  logic           [LANES-1:0]       tr_fb_valid;
  logic           [LANES-1:0]       tr_fb_ready;

  assign tree_sel = ctrl_cts_tree_i;

  for (genvar l = 0; l < LANES; l++) begin : gen_chain
    assign ch_start[l]      = ctrl_cts_start_i[l] && (ctrl_cts_job_i.op != OP_TREE);
    assign ch_kill[l]       = ctrl_cts_kill_i[l] && !tree_sel[l];
    assign ch_seq_valid[l]  = seq_cts_valid_i[l] && !tree_sel[l];
    assign ch_pass_ready[l] = ctrl_cts_pass_ready_i[l] && !tree_sel[l];
    assign ch_pad_ready[l]  = cts_pad_ready_i[l] && !tree_sel[l];
    assign ch_fb_valid[l]   = fb_cts_valid_i[l] && !tree_sel[l];

    hce_cts_chain #(
        .TMPL_WORDS((l == 0) ? WORD_BYTES : (WORD_BYTES / 2))
    ) u_cts_chain (
        .clk_i                (clk_i),
        .rst_ni               (rst_ni),
        .ctrl_cts_start_i     (ch_start[l]),
        .ctrl_cts_job_i       (ctrl_cts_job_i),
        .ctrl_cts_kill_i      (ch_kill[l]),
        .seq_cts_valid_i      (ch_seq_valid[l]),
        .seq_cts_ready_o      (ch_seq_ready[l]),
        .seq_cts_word_i       (seq_cts_word_i[l]),
        .cts_ctrl_pass_valid_o(ch_pass_valid[l]),
        .ctrl_cts_pass_ready_i(ch_pass_ready[l]),
        .cts_ctrl_pass_o      (ch_pass[l]),
        .cts_pad_valid_o      (ch_pad_valid[l]),
        .cts_pad_ready_i      (ch_pad_ready[l]),
        .cts_pad_word_o       (ch_pad_word[l]),
        .fb_valid_i           (ch_fb_valid[l]),
        .fb_ready_o           (ch_fb_ready[l]),
        .fb_word_i            (fb_word_i),
        .bb_patch_o           (cts_core_patch_o[l]),
        .cts_ctrl_idle_o      (ch_idle[l])
    );
  end

  if (TREE_JOBS != 1 && TREE_JOBS != 2) begin : gen_err_tree_jobs
    $error("hce_cluster_cts: TREE_JOBS must be 1 or 2");
  end

  // Lane 1 ran its last TREE start as the partner of lane 0's paired tree (else, with two
  // contexts, as a tree of its own on context 1).
  logic l1_partner_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l1_partner_q <= 1'b0;
    end else if (ctrl_cts_start_i[1]) begin
      l1_partner_q <= ctrl_cts_start_i[0];
    end
  end

  assign tr_start = ctrl_cts_start_i[0] && (ctrl_cts_job_i.op == OP_TREE);
  assign tr_pair = ctrl_cts_start_i[1] && (ctrl_cts_job_i.op == OP_TREE);
  assign tr_kill = ctrl_cts_kill_i[0] && tree_sel[0];
  assign tr_seq_valid = seq_cts_valid_i[0] && tree_sel[0];
  assign tr_pass_ready = ctrl_cts_pass_ready_i & tree_sel;
  assign tr_pad_ready = cts_pad_ready_i & tree_sel;
  assign tr_fb_valid = fb_cts_valid_i & tree_sel;

  if (TREE_JOBS == 1) begin : gen_tree1
    hce_cts_tree #(
        .CORE_ID      (CORE_ID),
        .STACK_ENTRIES(STACK_ENTRIES)
    ) u_cts_tree (
        .clk_i                (clk_i),
        .rst_ni               (rst_ni),
        .ctrl_cts_start_i     (tr_start),
        .ctrl_cts_pair_i      (tr_pair),
        .ctrl_cts_job_i       (ctrl_cts_job_i),
        .ctrl_cts_kill_i      (tr_kill),
        .ctrl_cts_release_i   (1'b0),
        .tree_limit_i         (tree_limit_i),
        .cts_ctrl_pass_valid_o(tr_pass_valid),
        .ctrl_cts_pass_ready_i(tr_pass_ready),
        .cts_ctrl_pass_o      (tr_pass),
        .cts_ctrl_join_o      (tr_join),
        .cts_ctrl_done_o      (tr_done),
        .cts_ctrl_err_o       (tr_err[0]),
        .cts_ctrl_err_status_o(tr_err_status[0]),
        .cts_ctrl_err_detail_o(tr_err_detail[0]),
        .cts_ctrl_idle_o      (tr_idle[0]),
        .seq_cts_valid_i      (tr_seq_valid),
        .seq_cts_ready_o      (tr_seq_ready[0]),
        .seq_cts_word_i       (seq_cts_word_i[0]),
        .cts_seq_cmd_valid_o  (cts_seq_cmd_valid_o[0]),
        .cts_seq_cmd_ready_i  (cts_seq_cmd_ready_i[0]),
        .cts_seq_cmd_o        (cts_seq_cmd_o[0]),
        .cts_pad_valid_o      (tr_pad_valid),
        .cts_pad_ready_i      (tr_pad_ready),
        .cts_pad_word_o       (tr_pad_word),
        .fb_valid_i           (tr_fb_valid),
        .fb_ready_o           (tr_fb_ready),
        .fb_word_i            (fb_word_i),
        .cts_out_valid_o      (cts_out_valid_o),
        .cts_out_ready_i      (cts_out_ready_i),
        .cts_out_o            (cts_out_o),
        .stack_inj_i          (stack_inj_i),
        .stack_inj_fired_o    (stack_inj_fired_o),
        .stack_evt_o          (stack_evt_o),
        .stack_scrub_i        (stack_scrub_i),
        .stack_scrub_valid_o  (stack_scrub_valid_o),
        .stack_scrub_addr_o   (stack_scrub_addr_o),
        .stack_init_done_o    (stack_init_done_o),
        .stack_rd_hold_i      (1'b0),
        .out_hold_i           (1'b0),
        .spill_ext_i          (1'b0),
        .out_busy_o           (),
        .out_start_o          (),
        .spill_start_o        ()
    );

    // Lane 1 issues no read command of its own: a paired tree reads through lane 0. Its
    // done is the end of its passes in a paired tree; it never takes the tree's error.
    logic unused_l1;
    assign unused_l1              = ^{cts_seq_cmd_ready_i[1], seq_cts_valid_i[1], l1_partner_q};
    assign cts_seq_cmd_valid_o[1] = 1'b0;
    assign cts_seq_cmd_o[1]       = '0;
    assign tr_err[1]              = 1'b0;
    assign tr_err_status[1]       = tr_err_status[0];
    assign tr_err_detail[1]       = tr_err_detail[0];
    assign tr_idle[1]             = tr_idle[0];
    assign tr_seq_ready[1]        = ch_seq_ready[1];
  end else begin : gen_tree2
    // Two contexts: lane 0's tree (paired or not) on context 0, lane 1's own tree on
    // context 1. A paired tree starts both lanes in one cycle (lane 0's start is the pair
    // flag there); lane 1 alone starts context 1.
    logic [LANES-1:0] d_start;
    logic [LANES-1:0] d_kill;
    logic [LANES-1:0] d_done;
    logic             d_end1;
    logic [LANES-1:0] d_idle;
    logic [LANES-1:0] d_err;

    assign d_start = {tr_pair && !ctrl_cts_start_i[0], tr_start};
    assign d_kill  = {ctrl_cts_kill_i[1] && tree_sel[1] && !l1_partner_q, tr_kill};

    hce_cts_tree_dual #(
        .CORE_ID      (CORE_ID),
        .STACK_ENTRIES(STACK_ENTRIES)
    ) u_cts_tree (
        .clk_i                (clk_i),
        .rst_ni               (rst_ni),
        .ctrl_cts_start_i     (d_start),
        .ctrl_cts_pair_i      (tr_pair),
        .ctrl_cts_job_i       (ctrl_cts_job_i),
        .ctrl_cts_kill_i      (d_kill),
        .ctrl_cts_release_i   (1'b0),
        .tree_limit_i         (tree_limit_i),
        .cts_ctrl_pass_valid_o(tr_pass_valid),
        .ctrl_cts_pass_ready_i(tr_pass_ready),
        .cts_ctrl_pass_o      (tr_pass),
        .cts_ctrl_join_o      (tr_join),
        .cts_ctrl_done_o      (d_done),
        .cts_ctrl_end1_o      (d_end1),
        .cts_ctrl_err_o       (d_err),
        .cts_ctrl_err_status_o(tr_err_status),
        .cts_ctrl_err_detail_o(tr_err_detail),
        .cts_ctrl_idle_o      (d_idle),
        .seq_cts_valid_i      ({seq_cts_valid_i[1] && tree_sel[1], tr_seq_valid}),
        .seq_cts_ready_o      (tr_seq_ready),
        .seq_cts_word_i       (seq_cts_word_i),
        .cts_seq_cmd_valid_o  (cts_seq_cmd_valid_o),
        .cts_seq_cmd_ready_i  (cts_seq_cmd_ready_i),
        .cts_seq_cmd_o        (cts_seq_cmd_o),
        .cts_pad_valid_o      (tr_pad_valid),
        .cts_pad_ready_i      (tr_pad_ready),
        .cts_pad_word_o       (tr_pad_word),
        .fb_valid_i           (tr_fb_valid),
        .fb_ready_o           (tr_fb_ready),
        .fb_word_i            (fb_word_i),
        .cts_out_valid_o      (cts_out_valid_o),
        .cts_out_ready_i      (cts_out_ready_i),
        .cts_out_o            (cts_out_o),
        .stack_inj_i          (stack_inj_i),
        .stack_inj_fired_o    (stack_inj_fired_o),
        .stack_evt_o          (stack_evt_o),
        .stack_scrub_i        (stack_scrub_i),
        .stack_scrub_valid_o  (stack_scrub_valid_o),
        .stack_scrub_addr_o   (stack_scrub_addr_o),
        .stack_init_done_o    (stack_init_done_o)
    );

    // A partner lane sees context 0's end of its passes and idle; a lane-1 tree its own.
    assign tr_done    = {l1_partner_q ? d_end1 : d_done[1], d_done[0]};
    assign tr_idle[0] = d_idle[0];
    assign tr_idle[1] = l1_partner_q ? d_idle[0] : d_idle[1];
    assign tr_err     = {d_err[1] && !l1_partner_q, d_err[0]};
  end

  // The lane's channels from the sequencer of its job. A lane takes the error of its own tree
  // only (a paired tree's error goes to lane 0). A chain lane always joins (its pass is due
  // whenever it waits for one).
  for (genvar l = 0; l < LANES; l++) begin : gen_cts_mux
    assign cts_ctrl_pass_valid_o[l] = tree_sel[l] ? tr_pass_valid[l] : ch_pass_valid[l];
    assign cts_ctrl_pass_o[l]       = tree_sel[l] ? tr_pass[l] : ch_pass[l];
    assign cts_ctrl_join_o[l]       = tree_sel[l] ? tr_join[l] : 1'b1;
    assign cts_ctrl_done_o[l]       = tree_sel[l] && tr_done[l];
    assign cts_ctrl_err_o[l]        = tree_sel[l] && tr_err[l];
    assign cts_ctrl_err_status_o[l] = tr_err_status[l];
    assign cts_ctrl_err_detail_o[l] = tr_err_detail[l];
    assign cts_ctrl_idle_o[l]       = tree_sel[l] ? tr_idle[l] : ch_idle[l];
    assign cts_pad_valid_o[l]       = tree_sel[l] ? tr_pad_valid[l] : ch_pad_valid[l];
    assign cts_pad_word_o[l]        = tree_sel[l] ? tr_pad_word[l] : ch_pad_word[l];
    assign cts_fb_ready_o[l]        = tree_sel[l] ? tr_fb_ready[l] : ch_fb_ready[l];
    assign seq_cts_ready_o[l]       = tree_sel[l] ? tr_seq_ready[l] : ch_seq_ready[l];
  end

endmodule
