// hce_cts_tree_dual_tb_top: test top of the two tree contexts of one core (hce_cts_tree_dual).
// Function : gives each context the port view of a lone hce_cts_tree, so the unit bench's
//            models run once per context: context 0's ports unprefixed (both lanes), context
//            1's with the prefix b_ (its lane 0 is the core's lane 1). Lane 1 goes to context
//            1 while lane1_b_i is high, else to context 0 (a paired tree). The job bus, the
//            feedback word and the output port are shared as in the cluster: one start per
//            cycle (context 0's job wins), lane 0's feedback word first (lane 1's waits), the
//            output words to the context whose job id they carry (bit 0: 1 for context 1).
//            The RAS ports are context 0's; context 1's are tied off.
// Latency  : none added.
// Handshake: as hce_cts_tree_dual.
module hce_cts_tree_dual_tb_top
  import hce_pkg::*;
  import hce_cluster_pkg::*;
#(
    parameter int unsigned CORE_ID = 0
) (
    input logic clk_i,  // eclk
    input logic rst_ni,  // async reset, active low
    input logic lane1_b_i,  // lane 1 runs context 1 (else context 0's lane 1)
    // Context 0 (lane 0, and lane 1 while lane1_b_i is low)
    input logic ctrl_cts_start_i,  // job start
    input logic ctrl_cts_pair_i,  // ... on both lanes
    input hce_cts_job_t ctrl_cts_job_i,  // its parameters
    input logic ctrl_cts_kill_i,  // kill
    input logic ctrl_cts_release_i,  // lane release
    input logic [7:0] tree_limit_i,  // node-stack limit
    output logic [LANES-1:0] cts_ctrl_pass_valid_o,  // pass offered
    input logic [LANES-1:0] ctrl_cts_pass_ready_i,  // pass taken
    output hce_cts_pass_t [LANES-1:0] cts_ctrl_pass_o,  // pass
    output logic [LANES-1:0] cts_ctrl_join_o,  // pass due
    output logic [LANES-1:0] cts_ctrl_done_o,  // done
    output logic cts_ctrl_err_o,  // stack error
    output hce_status_e cts_ctrl_err_status_o,  // its status
    output logic [15:0] cts_ctrl_err_detail_o,  // its word address
    output logic cts_ctrl_idle_o,  // context idle
    input logic seq_cts_valid_i,  // word offered
    output logic seq_cts_ready_o,  // word taken
    input hce_byte_word_t seq_cts_word_i,  // word
    output logic cts_seq_cmd_valid_o,  // command offered
    input logic cts_seq_cmd_ready_i,  // command taken
    output hce_cts_rd_t cts_seq_cmd_o,  // command
    output logic [LANES-1:0] cts_pad_valid_o,  // message word offered
    input logic [LANES-1:0] cts_pad_ready_i,  // message word taken
    output hce_byte_word_t [LANES-1:0] cts_pad_word_o,  // message word
    input logic [LANES-1:0] fb_valid_i,  // feedback offered
    output logic [LANES-1:0] fb_ready_o,  // feedback taken
    input hce_out_word_t fb_word_i,  // feedback word
    output logic cts_out_valid_o,  // output word offered
    input logic cts_out_ready_i,  // output word taken
    output hce_out_word_t cts_out_o,  // output word
    input hce_ecc_inj_t stack_inj_i,  // injection
    output logic stack_inj_fired_o,  // injection applied
    output hce_ecc_evt_t stack_evt_o,  // ECC event
    input hce_scrub_ctrl_t stack_scrub_i,  // scrub control
    output logic stack_scrub_valid_o,  // scrub report
    output logic [15:0] stack_scrub_addr_o,  // its word address
    // Context 1 (lane 1), in a one-context view: its lane 0 is lane 1
    input logic b_ctrl_cts_start_i,  // job start
    input logic b_ctrl_cts_pair_i,  // ... on both lanes
    input hce_cts_job_t b_ctrl_cts_job_i,  // its parameters
    input logic b_ctrl_cts_kill_i,  // kill
    input logic b_ctrl_cts_release_i,  // lane release
    input logic [7:0] b_tree_limit_i,  // node-stack limit
    output logic [LANES-1:0] b_cts_ctrl_pass_valid_o,  // pass offered
    input logic [LANES-1:0] b_ctrl_cts_pass_ready_i,  // pass taken
    output hce_cts_pass_t [LANES-1:0] b_cts_ctrl_pass_o,  // pass
    output logic [LANES-1:0] b_cts_ctrl_join_o,  // pass due
    output logic [LANES-1:0] b_cts_ctrl_done_o,  // done
    output logic b_cts_ctrl_err_o,  // stack error
    output hce_status_e b_cts_ctrl_err_status_o,  // its status
    output logic [15:0] b_cts_ctrl_err_detail_o,  // its word address
    output logic b_cts_ctrl_idle_o,  // context idle
    input logic b_seq_cts_valid_i,  // word offered
    output logic b_seq_cts_ready_o,  // word taken
    input hce_byte_word_t b_seq_cts_word_i,  // word
    output logic b_cts_seq_cmd_valid_o,  // command offered
    input logic b_cts_seq_cmd_ready_i,  // command taken
    output hce_cts_rd_t b_cts_seq_cmd_o,  // command
    output logic [LANES-1:0] b_cts_pad_valid_o,  // message word offered
    input logic [LANES-1:0] b_cts_pad_ready_i,  // message word taken
    output hce_byte_word_t [LANES-1:0] b_cts_pad_word_o,  // message word
    input logic [LANES-1:0] b_fb_valid_i,  // feedback offered
    output logic [LANES-1:0] b_fb_ready_o,  // feedback taken
    input hce_out_word_t b_fb_word_i,  // feedback word
    output logic b_cts_out_valid_o,  // output word offered
    input logic b_cts_out_ready_i,  // output word taken
    output hce_out_word_t b_cts_out_o,  // output word
    input hce_ecc_inj_t b_stack_inj_i,  // injection
    output logic b_stack_inj_fired_o,  // injection applied
    output hce_ecc_evt_t b_stack_evt_o,  // ECC event
    input hce_scrub_ctrl_t b_stack_scrub_i,  // scrub control
    output logic b_stack_scrub_valid_o,  // scrub report
    output logic [15:0] b_stack_scrub_addr_o,  // its word address
    output logic stack_init_done_o  // both banks zeroed
);

  logic           [LANES-1:0]       d_start;
  hce_cts_job_t                     d_job;
  logic           [LANES-1:0]       d_kill;
  logic           [LANES-1:0]       d_pass_valid;
  logic           [LANES-1:0]       d_pass_ready;
  hce_cts_pass_t  [LANES-1:0]       d_pass;
  logic           [LANES-1:0]       d_join;
  logic           [LANES-1:0]       d_done;
  logic                             d_end1;
  logic           [LANES-1:0]       d_err;
  hce_status_e    [LANES-1:0]       d_err_status;
  logic           [LANES-1:0][15:0] d_err_detail;
  logic           [LANES-1:0]       d_idle;
  logic           [LANES-1:0]       d_seq_valid;
  logic           [LANES-1:0]       d_seq_ready;
  hce_byte_word_t [LANES-1:0]       d_seq_word;
  logic           [LANES-1:0]       d_cmd_valid;
  logic           [LANES-1:0]       d_cmd_ready;
  hce_cts_rd_t    [LANES-1:0]       d_cmd;
  logic           [LANES-1:0]       d_pad_valid;
  logic           [LANES-1:0]       d_pad_ready;
  hce_byte_word_t [LANES-1:0]       d_pad_word;
  logic           [LANES-1:0]       d_fb_valid;
  logic           [LANES-1:0]       d_fb_ready;
  hce_out_word_t                    d_fb_word;
  logic                             d_out_valid;
  logic                             d_out_ready;
  hce_out_word_t                    d_out;
  logic                             out_b;
  logic                             fb_a0;
  logic                             unused_b;

  // Controller: one job bus, context 0's start first.
  assign d_start = {b_ctrl_cts_start_i, ctrl_cts_start_i};
  assign d_job = ctrl_cts_start_i ? ctrl_cts_job_i : b_ctrl_cts_job_i;
  assign d_kill = {b_ctrl_cts_kill_i, ctrl_cts_kill_i};

  // Lane 0 is context 0's; lane 1 is context 1's while lane1_b_i is high.
  assign cts_ctrl_pass_valid_o = {d_pass_valid[1] & ~lane1_b_i, d_pass_valid[0]};
  assign b_cts_ctrl_pass_valid_o = {1'b0, d_pass_valid[1] & lane1_b_i};
  assign cts_ctrl_pass_o = d_pass;
  assign b_cts_ctrl_pass_o = {d_pass[0], d_pass[1]};
  assign d_pass_ready = {
    lane1_b_i ? b_ctrl_cts_pass_ready_i[0] : ctrl_cts_pass_ready_i[1], ctrl_cts_pass_ready_i[0]
  };
  assign cts_ctrl_join_o = {d_join[1] & ~lane1_b_i, d_join[0]};
  assign b_cts_ctrl_join_o = {1'b0, d_join[1] & lane1_b_i};
  assign cts_ctrl_done_o = {d_end1 & ~lane1_b_i, d_done[0]};
  assign b_cts_ctrl_done_o = {1'b0, d_done[1]};
  assign cts_ctrl_err_o = d_err[0];
  assign cts_ctrl_err_status_o = d_err_status[0];
  assign cts_ctrl_err_detail_o = d_err_detail[0];
  assign cts_ctrl_idle_o = d_idle[0];
  assign b_cts_ctrl_err_o = d_err[1];
  assign b_cts_ctrl_err_status_o = d_err_status[1];
  assign b_cts_ctrl_err_detail_o = d_err_detail[1];
  assign b_cts_ctrl_idle_o = d_idle[1];

  // Sequencer words and commands: each context through its own lane.
  assign d_seq_valid = {b_seq_cts_valid_i, seq_cts_valid_i};
  assign d_seq_word = {b_seq_cts_word_i, seq_cts_word_i};
  assign seq_cts_ready_o = d_seq_ready[0];
  assign b_seq_cts_ready_o = d_seq_ready[1];
  assign cts_seq_cmd_valid_o = d_cmd_valid[0];
  assign b_cts_seq_cmd_valid_o = d_cmd_valid[1];
  assign cts_seq_cmd_o = d_cmd[0];
  assign b_cts_seq_cmd_o = d_cmd[1];
  assign d_cmd_ready = {b_cts_seq_cmd_ready_i, cts_seq_cmd_ready_i};

  // Messages
  assign cts_pad_valid_o = {d_pad_valid[1] & ~lane1_b_i, d_pad_valid[0]};
  assign b_cts_pad_valid_o = {1'b0, d_pad_valid[1] & lane1_b_i};
  assign cts_pad_word_o = d_pad_word;
  assign b_cts_pad_word_o = {d_pad_word[0], d_pad_word[1]};
  assign d_pad_ready = {lane1_b_i ? b_cts_pad_ready_i[0] : cts_pad_ready_i[1], cts_pad_ready_i[0]};

  // Feedback: one word for both lanes; lane 0's goes first, lane 1's waits for it.
  assign fb_a0 = fb_valid_i[0];
  assign d_fb_word = (fb_a0 || !lane1_b_i) ? fb_word_i : b_fb_word_i;
  assign d_fb_valid = {lane1_b_i ? (b_fb_valid_i[0] & ~fb_a0) : fb_valid_i[1], fb_valid_i[0]};
  assign fb_ready_o = {lane1_b_i ? 1'b1 : d_fb_ready[1], d_fb_ready[0]};
  assign b_fb_ready_o = {1'b1, lane1_b_i ? (d_fb_ready[1] & ~fb_a0) : 1'b1};

  // Output port: by the job id's bit 0.
  assign out_b = d_out.job_id[0];
  assign cts_out_valid_o = d_out_valid & ~out_b;
  assign b_cts_out_valid_o = d_out_valid & out_b;
  assign cts_out_o = d_out;
  assign b_cts_out_o = d_out;
  assign d_out_ready = out_b ? b_cts_out_ready_i : cts_out_ready_i;

  // Context 1's view has no RAS ports of its own.
  assign b_stack_inj_fired_o = 1'b0;
  assign b_stack_evt_o = '0;
  assign b_stack_scrub_valid_o = 1'b0;
  assign b_stack_scrub_addr_o = '0;
  assign unused_b = ^{b_ctrl_cts_pair_i, b_ctrl_cts_release_i, b_tree_limit_i,
      b_ctrl_cts_pass_ready_i[1], b_cts_pad_ready_i[1], b_fb_valid_i[1], b_stack_inj_i,
      b_stack_scrub_i};

  hce_cts_tree_dual #(
      .CORE_ID      (CORE_ID),
      .STACK_ENTRIES(64)
  ) u_dual (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .ctrl_cts_start_i     (d_start),
      .ctrl_cts_pair_i      (ctrl_cts_pair_i),
      .ctrl_cts_job_i       (d_job),
      .ctrl_cts_kill_i      (d_kill),
      .ctrl_cts_release_i   (ctrl_cts_release_i),
      .tree_limit_i         (tree_limit_i),
      .cts_ctrl_pass_valid_o(d_pass_valid),
      .ctrl_cts_pass_ready_i(d_pass_ready),
      .cts_ctrl_pass_o      (d_pass),
      .cts_ctrl_join_o      (d_join),
      .cts_ctrl_done_o      (d_done),
      .cts_ctrl_end1_o      (d_end1),
      .cts_ctrl_err_o       (d_err),
      .cts_ctrl_err_status_o(d_err_status),
      .cts_ctrl_err_detail_o(d_err_detail),
      .cts_ctrl_idle_o      (d_idle),
      .seq_cts_valid_i      (d_seq_valid),
      .seq_cts_ready_o      (d_seq_ready),
      .seq_cts_word_i       (d_seq_word),
      .cts_seq_cmd_valid_o  (d_cmd_valid),
      .cts_seq_cmd_ready_i  (d_cmd_ready),
      .cts_seq_cmd_o        (d_cmd),
      .cts_pad_valid_o      (d_pad_valid),
      .cts_pad_ready_i      (d_pad_ready),
      .cts_pad_word_o       (d_pad_word),
      .fb_valid_i           (d_fb_valid),
      .fb_ready_o           (d_fb_ready),
      .fb_word_i            (d_fb_word),
      .cts_out_valid_o      (d_out_valid),
      .cts_out_ready_i      (d_out_ready),
      .cts_out_o            (d_out),
      .stack_inj_i          (stack_inj_i),
      .stack_inj_fired_o    (stack_inj_fired_o),
      .stack_evt_o          (stack_evt_o),
      .stack_scrub_i        (stack_scrub_i),
      .stack_scrub_valid_o  (stack_scrub_valid_o),
      .stack_scrub_addr_o   (stack_scrub_addr_o),
      .stack_init_done_o    (stack_init_done_o)
  );

endmodule
