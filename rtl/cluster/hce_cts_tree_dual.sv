// hce_cts_tree_dual: two TREE contexts of one core (TREE_JOBS = 2), one per lane.
// Function : context 0 (hce_cts_tree, bank 0) runs lane 0's tree, and lane 1 too for a paired
//            tree; context 1 (bank 1, never paired) runs lane 1's tree. Each has its own stack
//            controller, read scheduler, template RAM, slot pool and node-stack bank of
//            STACK_ENTRIES / 2 entries (word address {bank, slot, word}). Shared here: lane 1's
//            pass, message and feedback channels (context 0's lane 1 while paired, else context
//            1's lane 0), the output port (one burst at a time, context 0 first, so spill bursts
//            leave in the core's sequence order, which both contexts count), one injection arm
//            (the first bank to write takes it), the lossless merge of the two banks' events
//            and scrub reports. ctrl_cts_release_i asks context 0 to give lane 1 up.
// Latency  : as hce_cts_tree; a bank-1 report that meets a bank-0 report or an older bank-1
//            one waits in a 4-entry queue, and bank 1's reads wait while it is not empty.
// Handshake: valid/ready per channel as hce_cts_tree. Lane 1 serves one context at a time: the
//            cluster starts context 1 only with lane 1 idle (not a paired tree's partner).
module hce_cts_tree_dual
  import hce_pkg::*;
  import hce_cluster_pkg::*;
#(
    parameter int unsigned CORE_ID       = 0,
    parameter int unsigned STACK_ENTRIES = 64  // both banks together
) (
    input logic clk_i,  // eclk
    input logic rst_ni,  // async reset, active low
    // Controller
    input logic [LANES-1:0] ctrl_cts_start_i,  // TREE job accepted on lane l
    input logic ctrl_cts_pair_i,  // lane 0's job takes both lanes
    input hce_cts_job_t ctrl_cts_job_i,  // its parameters
    input logic [LANES-1:0] ctrl_cts_kill_i,  // lane's job ended: drop it
    input logic ctrl_cts_release_i,  // paired tree: give lane 1 up
    input logic [7:0] tree_limit_i,  // EREG_TREE_LIMIT
    output logic [LANES-1:0] cts_ctrl_pass_valid_o,  // pass offered
    input logic [LANES-1:0] ctrl_cts_pass_ready_i,  // pass taken
    output hce_cts_pass_t [LANES-1:0] cts_ctrl_pass_o,  // pass
    output logic [LANES-1:0] cts_ctrl_join_o,  // a pass of the lane due
    output logic [LANES-1:0] cts_ctrl_done_o,  // the lane's one-leaf root sent
    output logic cts_ctrl_end1_o,  // paired tree: lane 1 has no further pass
    output logic [LANES-1:0] cts_ctrl_err_o,  // pulse: stack error
    output hce_status_e [LANES-1:0] cts_ctrl_err_status_o,  // its status
    output logic [LANES-1:0][15:0] cts_ctrl_err_detail_o,  // word address
    output logic [LANES-1:0] cts_ctrl_idle_o,  // context of the lane idle
    // Word streams from the lanes' sequencers (template, leaves, fills)
    input logic [LANES-1:0] seq_cts_valid_i,  // word offered
    output logic [LANES-1:0] seq_cts_ready_o,  // word taken (always)
    input hce_byte_word_t [LANES-1:0] seq_cts_word_i,  // word
    // Read commands through the lanes' sequencers
    output logic [LANES-1:0] cts_seq_cmd_valid_o,  // command offered
    input logic [LANES-1:0] cts_seq_cmd_ready_i,  // command taken
    output hce_cts_rd_t [LANES-1:0] cts_seq_cmd_o,  // command
    // Pass messages to the padding unit, per lane
    output logic [LANES-1:0] cts_pad_valid_o,  // word offered
    input logic [LANES-1:0] cts_pad_ready_i,  // word taken
    output hce_byte_word_t [LANES-1:0] cts_pad_word_o,  // word
    // Feedback from the squeeze unit, per lane
    input logic [LANES-1:0] fb_valid_i,  // word offered
    output logic [LANES-1:0] fb_ready_o,  // word taken
    input hce_out_word_t fb_word_i,  // DATA word
    // Output words (spill bursts, one-leaf roots)
    output logic cts_out_valid_o,  // word offered
    input logic cts_out_ready_i,  // word taken
    output hce_out_word_t cts_out_o,  // word
    // Node-stack RAS
    input hce_ecc_inj_t stack_inj_i,  // injection request
    output logic stack_inj_fired_o,  // injection applied
    output hce_ecc_evt_t stack_evt_o,  // ECC event of a read
    input hce_scrub_ctrl_t stack_scrub_i,  // scrub control
    output logic stack_scrub_valid_o,  // scrub: bad word
    output logic [15:0] stack_scrub_addr_o,  // its word address
    output logic stack_init_done_o  // both banks zeroed
);

  localparam int unsigned JOBS = 2;
  localparam int unsigned BANK_ENTRIES = STACK_ENTRIES / 2;
  // Bank 1's RAS queues: bank 1's reads wait while one holds an entry; a read's event comes 2
  // cycles after its grant and a scrub report at most one held find and 2 reads in flight
  // later, so at most 4 entries are ever waiting.
  localparam int unsigned RASQ_DEPTH = 4;
  localparam int unsigned RASQ_CNT_W = $clog2(RASQ_DEPTH + 1);
  localparam int unsigned EVT_W = $bits(hce_ecc_evt_t);

  // A bank holds a whole job (13 live entries, 4 prefetched leaves, one fill) only from 32
  // entries up; a smaller stack keeps one context.
  if (STACK_ENTRIES < 64 || STACK_ENTRIES > 256 || (STACK_ENTRIES & (STACK_ENTRIES - 1)) != 0)
  begin : gen_err_entries
    $error("hce_cts_tree_dual: STACK_ENTRIES must be a power of two, 64 to 256");
  end
  if (LANES != 2) begin : gen_err_lanes
    $error("hce_cts_tree_dual: two lanes per core");
  end

  // Per context, in the context's own lane numbering (context 1's lane 0 is lane 1). Context
  // 0's end of lane 1 (done bit 1) stays high after a release until its next start, while lane
  // 1 may already run context 1: it has its own output, read only for a partner lane.
  logic           [      JOBS-1:0]            x_start;
  logic           [      JOBS-1:0]            x_pair;
  logic           [      JOBS-1:0]            x_kill;
  logic           [      JOBS-1:0]            x_release;
  logic           [      JOBS-1:0][LANES-1:0] x_pass_valid;
  logic           [      JOBS-1:0][LANES-1:0] x_pass_ready;
  hce_cts_pass_t  [      JOBS-1:0][LANES-1:0] x_pass;
  logic           [      JOBS-1:0][LANES-1:0] x_join;
  logic           [      JOBS-1:0][LANES-1:0] x_done;
  logic           [      JOBS-1:0][LANES-1:0] x_pad_valid;
  logic           [      JOBS-1:0][LANES-1:0] x_pad_ready;
  hce_byte_word_t [      JOBS-1:0][LANES-1:0] x_pad_word;
  logic           [      JOBS-1:0][LANES-1:0] x_fb_valid;
  logic           [      JOBS-1:0][LANES-1:0] x_fb_ready;
  logic           [      JOBS-1:0]            x_out_valid;
  logic           [      JOBS-1:0]            x_out_ready;
  hce_out_word_t  [      JOBS-1:0]            x_out;
  // Signals between the two contexts are kept apart per context (a bit of one shared vector
  // would look like a combinational loop through the other context).
  logic                                       out_hold0;
  logic                                       out_hold1;
  logic                                       out_start0;
  hce_ecc_inj_t                               inj0;
  hce_ecc_inj_t                               inj1;
  logic                                       inj_fired0;
  logic                                       inj_fired1;
  logic           [      JOBS-1:0]            x_spill_ext;
  logic           [      JOBS-1:0]            x_out_busy;
  logic           [      JOBS-1:0]            x_spill_start;
  hce_ecc_evt_t   [      JOBS-1:0]            x_evt;
  logic           [      JOBS-1:0]            x_scrub_valid;
  logic           [      JOBS-1:0][     15:0] x_scrub_addr;
  logic           [      JOBS-1:0]            x_init_done;
  // RAS merge: bank 1's event and scrub-report queues, bank 1's read hold
  logic                                       inj_done_q;
  logic           [      JOBS-1:0]            evt_any;
  logic                                       evq_in_valid;
  logic                                       evq_in_ready;
  logic                                       evq_out_valid;
  logic           [     EVT_W-1:0]            evq_out;
  logic           [RASQ_CNT_W-1:0]            evq_count;
  logic                                       scq_in_valid;
  logic                                       scq_in_ready;
  logic                                       scq_out_valid;
  logic           [          15:0]            scq_out;
  logic           [RASQ_CNT_W-1:0]            scq_count;
  logic                                       rd_hold1;

  // ---------------------------------------------------------------------------------------------
  // Lane binding. Context 0 takes lane 0's start, kill and channels and, for a paired tree,
  // lane 1's pass, message and feedback channels; context 1 takes lane 1's.
  // ---------------------------------------------------------------------------------------------
  assign x_start                  = ctrl_cts_start_i;
  assign x_pair                   = {1'b0, ctrl_cts_pair_i};
  assign x_kill                   = ctrl_cts_kill_i;
  assign x_release                = {1'b0, ctrl_cts_release_i};

  assign x_pass_ready[0]          = ctrl_cts_pass_ready_i;
  assign x_pass_ready[1]          = {1'b0, ctrl_cts_pass_ready_i[1]};
  assign x_pad_ready[0]           = cts_pad_ready_i;
  assign x_pad_ready[1]           = {1'b0, cts_pad_ready_i[1]};
  assign x_fb_valid[0]            = fb_valid_i;
  assign x_fb_valid[1]            = {1'b0, fb_valid_i[1]};

  // Lane 0: context 0 only. Lane 1: context 0's lane 1 or context 1's lane 0, never both.
  assign cts_ctrl_pass_valid_o[0] = x_pass_valid[0][0];
  assign cts_ctrl_pass_o[0]       = x_pass[0][0];
  assign cts_ctrl_pass_valid_o[1] = x_pass_valid[0][1] | x_pass_valid[1][0];
  assign cts_ctrl_pass_o[1]       = x_pass_valid[1][0] ? x_pass[1][0] : x_pass[0][1];
  assign cts_pad_valid_o[0]       = x_pad_valid[0][0];
  assign cts_pad_word_o[0]        = x_pad_word[0][0];
  assign cts_pad_valid_o[1]       = x_pad_valid[0][1] | x_pad_valid[1][0];
  assign cts_pad_word_o[1]        = x_pad_valid[1][0] ? x_pad_word[1][0] : x_pad_word[0][1];
  // Each context takes only the feedback it expects and is ready outside it.
  assign fb_ready_o[0]            = x_fb_ready[0][0];
  assign fb_ready_o[1]            = x_fb_ready[0][1] & x_fb_ready[1][0];
  assign cts_ctrl_join_o[0]       = x_join[0][0];
  assign cts_ctrl_join_o[1]       = x_join[0][1] | x_join[1][0];
  assign cts_ctrl_done_o[0]       = x_done[0][0];
  assign cts_ctrl_done_o[1]       = x_done[1][0];
  assign cts_ctrl_end1_o          = x_done[0][1];

  // ---------------------------------------------------------------------------------------------
  // Output port: one burst at a time. A context starts a burst only while the other's output
  // unit is idle, context 1 not in a cycle where context 0 starts one, so bursts leave in the
  // order of their numbers in the core's spill sequence; each context counts the other's.
  // ---------------------------------------------------------------------------------------------
  assign out_hold0                = x_out_busy[1];
  assign out_hold1                = x_out_busy[0] | out_start0;
  assign x_spill_ext[0]           = x_spill_start[1];
  assign x_spill_ext[1]           = x_spill_start[0];

  assign cts_out_valid_o          = x_out_valid != '0;
  assign cts_out_o                = x_out_valid[1] ? x_out[1] : x_out[0];
  assign x_out_ready[0]           = cts_out_ready_i & ~x_out_valid[1];
  assign x_out_ready[1]           = cts_out_ready_i;

  // ---------------------------------------------------------------------------------------------
  // Injection: one flip per arm, into the first bank with a user write (bank 0 in a tie).
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    inj0     = stack_inj_i;
    inj0.arm = stack_inj_i.arm & ~inj_done_q;
    inj1     = stack_inj_i;
    inj1.arm = stack_inj_i.arm & ~inj_done_q & ~inj_fired0;
  end

  assign stack_inj_fired_o = inj_fired0 | inj_fired1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_done_q <= 1'b0;
    end else if (!stack_inj_i.arm) begin
      inj_done_q <= 1'b0;
    end else if (stack_inj_fired_o) begin
      inj_done_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Event and scrub-report merge, without loss: bank 0's report in its cycle; bank 1's in its
  // cycle when no bank-0 report and no older bank-1 report is there, else into its queue,
  // which leaves oldest first in cycles without a bank-0 report. While a queue holds an entry,
  // bank 1 gets no read grant (its reports stop 2 cycles later), so the queues never fill (the
  // dual checker asserts it). Bank 0's reads never wait.
  // ---------------------------------------------------------------------------------------------
  for (genvar j = 0; j < JOBS; j++) begin : gen_evt_any
    assign evt_any[j] = x_evt[j].corr | x_evt[j].uncorr;
  end

  assign evq_in_valid = evt_any[1] && (evt_any[0] || evq_out_valid);

  always_comb begin
    if (evt_any[0]) begin
      stack_evt_o = x_evt[0];
    end else if (evq_out_valid) begin
      stack_evt_o = hce_ecc_evt_t'(evq_out);
    end else begin
      stack_evt_o = x_evt[1];
    end
  end

  hce_sync_fifo #(
      .WIDTH(EVT_W),
      .DEPTH(RASQ_DEPTH)
  ) u_evt_q (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (evq_in_valid),
      .in_ready_o (evq_in_ready),
      .in_data_i  (EVT_W'(x_evt[1])),
      .out_valid_o(evq_out_valid),
      .out_ready_i(!evt_any[0]),
      .out_data_o (evq_out),
      .count_o    (evq_count)
  );

  assign scq_in_valid = x_scrub_valid[1] && (x_scrub_valid[0] || scq_out_valid);
  assign stack_scrub_valid_o = x_scrub_valid[0] | scq_out_valid | x_scrub_valid[1];
  assign stack_scrub_addr_o = x_scrub_valid[0] ? x_scrub_addr[0] :
      scq_out_valid ? scq_out : x_scrub_addr[1];

  hce_sync_fifo #(
      .WIDTH(16),
      .DEPTH(RASQ_DEPTH)
  ) u_scrub_q (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (scq_in_valid),
      .in_ready_o (scq_in_ready),
      .in_data_i  (x_scrub_addr[1]),
      .out_valid_o(scq_out_valid),
      .out_ready_i(!x_scrub_valid[0]),
      .out_data_o (scq_out),
      .count_o    (scq_count)
  );

  assign rd_hold1 = (evq_count != '0) || (scq_count != '0);

  assign stack_init_done_o = &x_init_done;

  // ---------------------------------------------------------------------------------------------
  // The two contexts
  // ---------------------------------------------------------------------------------------------
  for (genvar j = 0; j < JOBS; j++) begin : gen_ctx
    logic inj_fired_ctx;
    logic out_start_ctx;
    if (j == 0) begin : gen_ctx0
      assign inj_fired0 = inj_fired_ctx;
      assign out_start0 = out_start_ctx;
    end else begin : gen_ctx1
      // Context 0 goes first in a tie, so context 1's start holds nothing back.
      logic unused_out_start;
      assign inj_fired1       = inj_fired_ctx;
      assign unused_out_start = out_start_ctx;
    end
    hce_cts_tree #(
        .CORE_ID      (CORE_ID),
        .STACK_ENTRIES(BANK_ENTRIES),
        .BANK         (j),
        .PAIR_EN      (j == 0)
    ) u_tree (
        .clk_i                (clk_i),
        .rst_ni               (rst_ni),
        .ctrl_cts_start_i     (x_start[j]),
        .ctrl_cts_pair_i      (x_pair[j]),
        .ctrl_cts_job_i       (ctrl_cts_job_i),
        .ctrl_cts_kill_i      (x_kill[j]),
        .ctrl_cts_release_i   (x_release[j]),
        .tree_limit_i         (tree_limit_i),
        .cts_ctrl_pass_valid_o(x_pass_valid[j]),
        .ctrl_cts_pass_ready_i(x_pass_ready[j]),
        .cts_ctrl_pass_o      (x_pass[j]),
        .cts_ctrl_join_o      (x_join[j]),
        .cts_ctrl_done_o      (x_done[j]),
        .cts_ctrl_err_o       (cts_ctrl_err_o[j]),
        .cts_ctrl_err_status_o(cts_ctrl_err_status_o[j]),
        .cts_ctrl_err_detail_o(cts_ctrl_err_detail_o[j]),
        .cts_ctrl_idle_o      (cts_ctrl_idle_o[j]),
        .seq_cts_valid_i      (seq_cts_valid_i[j]),
        .seq_cts_ready_o      (seq_cts_ready_o[j]),
        .seq_cts_word_i       (seq_cts_word_i[j]),
        .cts_seq_cmd_valid_o  (cts_seq_cmd_valid_o[j]),
        .cts_seq_cmd_ready_i  (cts_seq_cmd_ready_i[j]),
        .cts_seq_cmd_o        (cts_seq_cmd_o[j]),
        .cts_pad_valid_o      (x_pad_valid[j]),
        .cts_pad_ready_i      (x_pad_ready[j]),
        .cts_pad_word_o       (x_pad_word[j]),
        .fb_valid_i           (x_fb_valid[j]),
        .fb_ready_o           (x_fb_ready[j]),
        .fb_word_i            (fb_word_i),
        .cts_out_valid_o      (x_out_valid[j]),
        .cts_out_ready_i      (x_out_ready[j]),
        .cts_out_o            (x_out[j]),
        .stack_inj_i          ((j == 0) ? inj0 : inj1),
        .stack_inj_fired_o    (inj_fired_ctx),
        .stack_evt_o          (x_evt[j]),
        .stack_scrub_i        (stack_scrub_i),
        .stack_scrub_valid_o  (x_scrub_valid[j]),
        .stack_scrub_addr_o   (x_scrub_addr[j]),
        .stack_init_done_o    (x_init_done[j]),
        .stack_rd_hold_i      ((j == 0) ? 1'b0 : rd_hold1),
        .out_hold_i           ((j == 0) ? out_hold0 : out_hold1),
        .spill_ext_i          (x_spill_ext[j]),
        .out_busy_o           (x_out_busy[j]),
        .out_start_o          (out_start_ctx),
        .spill_start_o        (x_spill_start[j])
    );
  end

endmodule
