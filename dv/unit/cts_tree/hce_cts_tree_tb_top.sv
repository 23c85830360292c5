// hce_cts_tree_tb_top: test top of the sequencer and the tree sequencer of lane 0 together.
// Function : hce_seq (both lanes, lane 1 idle) with its lane-0 chain and tree ports connected
//            to hce_cts_tree, as the cluster connects them; the read-command, read-data,
//            controller, pass, message, feedback, output and RAS ports come out flat for the
//            cocotb bench.
// Latency  : none added.
// Handshake: as the two units.
module hce_cts_tree_tb_top
  import hce_pkg::*;
  import hce_cluster_pkg::*;
#(
    parameter int unsigned CORE_ID    = 0,
    parameter int unsigned AXI_DATA_W = 128
) (
    input  logic                             clk_i,                  // eclk
    input  logic                             rst_ni,                 // reset, active low
    // Controller
    input  logic                             ctrl_start_i,           // lane-0 TREE job start
    input  hce_seq_job_t                     ctrl_seq_job_i,         // its read segments
    input  logic                             ctrl_cts_pair_i,        // ... on both lanes
    input  hce_cts_job_t                     ctrl_cts_job_i,         // its tree fields
    input  logic                             ctrl_kill_i,            // lane-0 kill
    input  logic            [           7:0] tree_limit_i,           // node-stack limit
    output logic                             seq_ctrl_idle_o,        // sequencer lane 0 idle
    output logic                             seq_ctrl_poison_o,      // poisoned beat
    output logic                             seq_ctrl_bus_err_o,     // with poison: bus error
    output logic                             seq_pad_valid_o,        // a word for the padding unit
    output logic            [     LANES-1:0] cts_ctrl_pass_valid_o,  // pass offered
    input  logic            [     LANES-1:0] ctrl_cts_pass_ready_i,  // pass taken
    output hce_cts_pass_t   [     LANES-1:0] cts_ctrl_pass_o,        // pass
    output logic            [     LANES-1:0] cts_ctrl_join_o,        // a pass due
    output logic            [     LANES-1:0] cts_ctrl_done_o,        // root sent / lane 1 end
    output logic                             cts_ctrl_err_o,         // stack error
    output hce_status_e                      cts_ctrl_err_status_o,  // its status
    output logic            [          15:0] cts_ctrl_err_detail_o,  // its detail
    output logic                             cts_ctrl_idle_o,        // tree sequencer idle
    // Read commands and lane-0 read data
    output logic                             rd_cmd_valid_o,         // command offered
    input  logic                             rd_cmd_ready_i,         // command taken
    output hce_rd_cmd_t                      rd_cmd_o,               // command
    input  logic                             rd_valid_i,             // lane-0 beat offered
    output logic                             rd_ready_o,             // lane-0 beat taken
    input  hce_rd_meta_t                     rd_meta_i,              // beat side channel
    input  logic            [AXI_DATA_W-1:0] rd_data_i,              // beat bytes
    // Pass message, feedback, output words
    output logic            [     LANES-1:0] cts_pad_valid_o,        // message word offered
    input  logic            [     LANES-1:0] cts_pad_ready_i,        // message word taken
    output hce_byte_word_t  [     LANES-1:0] cts_pad_word_o,         // message word
    input  logic            [     LANES-1:0] fb_valid_i,             // feedback word offered
    output logic            [     LANES-1:0] fb_ready_o,             // feedback word taken
    input  hce_out_word_t                    fb_word_i,              // feedback word
    output logic                             cts_out_valid_o,        // output word offered
    input  logic                             cts_out_ready_i,        // output word taken
    output hce_out_word_t                    cts_out_o,              // output word
    // Node-stack RAS
    input  hce_ecc_inj_t                     stack_inj_i,            // injection
    output logic                             stack_inj_fired_o,      // injection applied
    output hce_ecc_evt_t                     stack_evt_o,            // ECC event
    input  hce_scrub_ctrl_t                  stack_scrub_i,          // scrub control
    output logic                             stack_scrub_valid_o,    // scrub report
    output logic            [          15:0] stack_scrub_addr_o,     // its address
    output logic                             stack_init_done_o       // stack swept after reset
);

  logic           [LANES-1:0]                 seq_idle;
  logic           [LANES-1:0]                 seq_poison;
  logic           [LANES-1:0]                 seq_bus_err;
  logic           [LANES-1:0]                 rd_valid;
  logic           [LANES-1:0]                 rd_ready;
  hce_rd_meta_t   [LANES-1:0]                 rd_meta;
  logic           [LANES-1:0][AXI_DATA_W-1:0] rd_data;
  logic           [LANES-1:0]                 pad_valid;
  hce_byte_word_t [LANES-1:0]                 pad_word;
  logic           [LANES-1:0]                 cts_valid;
  logic           [LANES-1:0]                 cts_ready;
  hce_byte_word_t [LANES-1:0]                 cts_word;
  logic           [LANES-1:0]                 cmd_valid;
  logic           [LANES-1:0]                 cmd_ready;
  hce_cts_rd_t    [LANES-1:0]                 cmd;

  assign rd_valid = {1'b0, rd_valid_i};
  assign rd_meta  = {hce_rd_meta_t'('0), rd_meta_i};
  assign rd_data  = {{AXI_DATA_W{1'b0}}, rd_data_i};

  hce_seq #(
      .CORE_ID   (CORE_ID),
      .AXI_DATA_W(AXI_DATA_W)
  ) u_seq (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .ctrl_seq_start_i   ({1'b0, ctrl_start_i}),
      .ctrl_seq_job_i     (ctrl_seq_job_i),
      .ctrl_seq_kill_i    ({1'b0, ctrl_kill_i}),
      .seq_ctrl_idle_o    (seq_idle),
      .seq_ctrl_poison_o  (seq_poison),
      .seq_ctrl_bus_err_o (seq_bus_err),
      .rd_cmd_valid_o     (rd_cmd_valid_o),
      .rd_cmd_ready_i     (rd_cmd_ready_i),
      .rd_cmd_o           (rd_cmd_o),
      .rd_valid_i         (rd_valid),
      .rd_ready_o         (rd_ready),
      .rd_meta_i          (rd_meta),
      .rd_data_i          (rd_data),
      .seq_pad_valid_o    (pad_valid),
      .seq_pad_ready_i    ('1),
      .seq_pad_word_o     (pad_word),
      .seq_cts_valid_o    (cts_valid),
      .seq_cts_ready_i    (cts_ready),
      .seq_cts_word_o     (cts_word),
      .cts_seq_cmd_valid_i(cmd_valid),
      .cts_seq_cmd_ready_o(cmd_ready),
      .cts_seq_cmd_i      (cmd)
  );

  assign seq_ctrl_idle_o    = seq_idle[0];
  assign seq_ctrl_poison_o  = seq_poison[0];
  assign seq_ctrl_bus_err_o = seq_bus_err[0];
  assign seq_pad_valid_o    = pad_valid[0];
  assign rd_ready_o         = rd_ready[0];
  assign cts_ready[1]       = 1'b1;
  assign cmd_valid[1]       = 1'b0;
  assign cmd[1]             = '0;

  hce_cts_tree #(
      .CORE_ID      (CORE_ID),
      .STACK_ENTRIES(64)
  ) u_tree (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .ctrl_cts_start_i     (ctrl_start_i),
      .ctrl_cts_pair_i      (ctrl_cts_pair_i),
      .ctrl_cts_job_i       (ctrl_cts_job_i),
      .ctrl_cts_kill_i      (ctrl_kill_i),
      .ctrl_cts_release_i   (1'b0),
      .tree_limit_i         (tree_limit_i),
      .cts_ctrl_pass_valid_o(cts_ctrl_pass_valid_o),
      .ctrl_cts_pass_ready_i(ctrl_cts_pass_ready_i),
      .cts_ctrl_pass_o      (cts_ctrl_pass_o),
      .cts_ctrl_join_o      (cts_ctrl_join_o),
      .cts_ctrl_done_o      (cts_ctrl_done_o),
      .cts_ctrl_err_o       (cts_ctrl_err_o),
      .cts_ctrl_err_status_o(cts_ctrl_err_status_o),
      .cts_ctrl_err_detail_o(cts_ctrl_err_detail_o),
      .cts_ctrl_idle_o      (cts_ctrl_idle_o),
      .seq_cts_valid_i      (cts_valid[0]),
      .seq_cts_ready_o      (cts_ready[0]),
      .seq_cts_word_i       (cts_word[0]),
      .cts_seq_cmd_valid_o  (cmd_valid[0]),
      .cts_seq_cmd_ready_i  (cmd_ready[0]),
      .cts_seq_cmd_o        (cmd[0]),
      .cts_pad_valid_o      (cts_pad_valid_o),
      .cts_pad_ready_i      (cts_pad_ready_i),
      .cts_pad_word_o       (cts_pad_word_o),
      .fb_valid_i           (fb_valid_i),
      .fb_ready_o           (fb_ready_o),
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

endmodule
