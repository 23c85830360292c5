// hce_cts_tree_chk: checker of the tree sequencer (concurrent SVA).
// Function : the job's fields inside the decode rules at its start; handshakes (pass,
//            message, read-command channels held with a stable payload until taken or the
//            job is killed; output bursts held always, also across a kill), the word stream
//            and, outside a feedback, the feedback port always taken; per lane for the pass
//            and message channels, the root pass on lane 0 only; stack depth bounds (live
//            entries at most 13, spilled entries below the depth, on-chip entries within the
//            limit, one more during a fill); spill ordering (a fill reads back a spilled entry
//            whose burst has been started: its sequence number is at most the core's spill
//            count); slot reservations only of free slots; burst and message starts only on
//            an idle sub-unit; no user read and write of one RAM word in one cycle; one error
//            report per job.
// Latency  : properties sampled at the rising edge of clk_i; disabled in reset.
// Handshake: observes only.
module hce_cts_tree_chk
  import hce_pkg::*;
  import hce_cluster_pkg::*;
#(
    parameter  int unsigned STACK_ENTRIES = 64,
    localparam int unsigned SLOT_W        = $clog2(STACK_ENTRIES),
    localparam int unsigned RAM_ADDR_W    = SLOT_W + 3
) (
    input logic                               clk_i,                  // eclk
    input logic                               rst_ni,                 // reset, active low
    input logic                               ctrl_cts_start_i,       // job start
    input hce_cts_job_t                       ctrl_cts_job_i,         // its fields
    input logic                               ctrl_cts_kill_i,        // job kill
    input logic           [        LANES-1:0] cts_ctrl_pass_valid_o,  // pass offered
    input logic           [        LANES-1:0] ctrl_cts_pass_ready_i,  // pass taken
    input hce_cts_pass_t  [        LANES-1:0] cts_ctrl_pass_o,        // pass
    input logic           [        LANES-1:0] cts_pad_valid_o,        // message word offered
    input logic           [        LANES-1:0] cts_pad_ready_i,        // message word taken
    input hce_byte_word_t [        LANES-1:0] cts_pad_word_o,         // message word
    input logic                               cts_seq_cmd_valid_o,    // read command offered
    input logic                               cts_seq_cmd_ready_i,    // read command taken
    input hce_cts_rd_t                        cts_seq_cmd_o,          // read command
    input logic                               cts_out_valid_o,        // output word offered
    input logic                               cts_out_ready_i,        // output word taken
    input hce_out_word_t                      cts_out_o,              // output word
    input logic                               seq_cts_ready_o,        // word stream ready
    input logic                               cts_ctrl_err_o,         // error report
    input logic                               cts_ctrl_idle_o,        // idle
    input logic           [              4:0] depth_q,                // live entries
    input logic           [              4:0] spilled_q,              // spilled entries
    input logic           [         SLOT_W:0] limit_q,                // on-chip limit
    input logic           [              7:0] spill_cnt_q,            // spill bursts started
    input logic                               fill_ack,               // fill command loaded
    input logic           [              7:0] fill_seq,               // its sequence number
    input logic           [STACK_ENTRIES-1:0] free_q,                 // free slots
    input logic           [       SLOT_W-1:0] free_first,             // slot reserved
    input logic                               ctl_alloc,              // fill reservation
    input logic                               leaf_alloc_gnt,         // leaf reservation
    input logic                               out_start,              // burst start
    input logic                               out_busy,               // burst running
    input logic           [        LANES-1:0] do_pass,                // pass taken
    input logic           [        LANES-1:0] msg_busy,               // message running
    input logic                               ram_usr_rd,             // user read of the RAM
    input logic           [   RAM_ADDR_W-1:0] ram_usr_rd_addr,        // its address
    input logic                               ram_usr_wr,             // user write of the RAM
    input logic           [   RAM_ADDR_W-1:0] ram_usr_wr_addr,        // its address
    input logic                               err_sent_q              // error reported in this job
);

  // The decode rules the unit relies on: 1..4,096 leaves, node_len 1..64, a template of
  // 1..255 bytes holding both children.
  hce_tree_params_t start_tp;
  assign start_tp = hce_tree_params_t'(ctrl_cts_job_i.params);

  a_job_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctrl_cts_start_i |-> (start_tp.leaf_count >= 16'd1) &&
      (start_tp.leaf_count <= 16'(TREE_LEAVES_MAX)) && (start_tp.node_len >= 8'd1) &&
      (start_tp.node_len <= 8'd64) && (ctrl_cts_job_i.tmpl_len >= 16'd1) &&
      (ctrl_cts_job_i.tmpl_len <= 16'd255) &&
      (16'(start_tp.child_off) + 16'(2 * start_tp.node_len) <= ctrl_cts_job_i.tmpl_len))
  else $error("hce_cts_tree_chk: TREE job outside the decode rules");

  // Channels that a kill may drop: valid held and payload stable unless the job is killed.
  for (genvar l = 0; l < LANES; l++) begin : gen_lane
    a_pass_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cts_ctrl_pass_valid_o[l] && !ctrl_cts_pass_ready_i[l] && !ctrl_cts_kill_i |=>
        cts_ctrl_pass_valid_o[l] && $stable(
        cts_ctrl_pass_o[l]
    ))
    else $error("hce_cts_tree_chk: pass dropped or changed while stalled");

    a_pad_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cts_pad_valid_o[l] && !cts_pad_ready_i[l] && !ctrl_cts_kill_i |=>
        cts_pad_valid_o[l] && $stable(
        cts_pad_word_o[l]
    ))
    else $error("hce_cts_tree_chk: message word dropped or changed while stalled");

    a_pad_bytes :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cts_pad_valid_o[l] |-> (cts_pad_word_o[l].nbytes >= 1) &&
        (cts_pad_word_o[l].nbytes <= 8) &&
        (cts_pad_word_o[l].last || (cts_pad_word_o[l].nbytes == 4'd8)))
    else $error("hce_cts_tree_chk: message word byte count");

    a_msg_start_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni) do_pass[l] |-> !msg_busy[l])
    else $error("hce_cts_tree_chk: message started while one runs");
  end

  // The root pass runs on lane 0 (its DIGEST goes out before lane 0's STATUS word).
  a_root_lane0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cts_ctrl_pass_valid_o[1] |-> !cts_ctrl_pass_o[1].last)
  else $error("hce_cts_tree_chk: root pass offered on lane 1");

  a_cmd_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cts_seq_cmd_valid_o && !cts_seq_cmd_ready_i && !ctrl_cts_kill_i |=>
      cts_seq_cmd_valid_o && $stable(
      cts_seq_cmd_o
  ))
  else $error("hce_cts_tree_chk: read command dropped or changed while stalled");

  // Output bursts are finished across a kill.
  hce_hs_chk #(
      .WIDTH($bits(hce_out_word_t))
  ) u_out_hs_chk (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(cts_out_valid_o),
      .ready_i(cts_out_ready_i),
      .data_i (cts_out_o)
  );

  a_seq_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seq_cts_ready_o)
  else $error("hce_cts_tree_chk: the lane's word stream must always be taken");

  a_cmd_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cts_seq_cmd_valid_o |-> (cts_seq_cmd_o.len >= 1) && (cts_seq_cmd_o.len <= 64))
  else $error("hce_cts_tree_chk: read command length outside 1..64");

  // Stack depth bounds.
  // Pushes stop at the one-lane evaluation's largest stack (13 at 4,096 leaves).
  a_depth_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni) depth_q <= 5'd13)
  else $error("hce_cts_tree_chk: more than 13 live entries");

  a_spilled_below :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (depth_q != 5'd0) |-> (spilled_q < depth_q))
  else $error("hce_cts_tree_chk: the top entry is spilled");

  // A fill may bring one entry above the limit back until its combine (a right child that was
  // pending while leaves were pushed above it has its spilled sibling filled at the limit).
  a_onchip_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (depth_q >= spilled_q) |-> ((SLOT_W + 1)'(depth_q - spilled_q) <= limit_q + 1'b1))
  else $error("hce_cts_tree_chk: on-chip entries more than one above the limit");

  // Spill ordering: the entry read back was spilled by a burst already started, and the
  // number lies in the read DMA's window (else the read would be held for ever).
  a_fill_seq :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_ack |-> spill_seq_ok(
      spill_cnt_q, fill_seq
  ))
  else $error("hce_cts_tree_chk: spill read of a burst not started or outside the window");

  a_fill_spilled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_ack |-> (spilled_q != 5'd0))
  else $error("hce_cts_tree_chk: spill read with no spilled entry");

  // Slot reservations.
  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ctl_alloc || leaf_alloc_gnt) |-> free_q[free_first])
  else $error("hce_cts_tree_chk: reservation of a slot in use");

  a_alloc_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ctl_alloc && leaf_alloc_gnt))
  else $error("hce_cts_tree_chk: two reservations in one cycle");

  // Sub-unit starts.
  // A kill drops the job at once: no output burst starts in its cycle.
  a_out_start_kill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctrl_cts_kill_i |-> !out_start)
  else $error("hce_cts_tree_chk: output burst started in a kill cycle");

  a_out_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_start |-> !out_busy)
  else $error("hce_cts_tree_chk: burst started while one runs");

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctrl_cts_start_i |-> cts_ctrl_idle_o)
  else $error("hce_cts_tree_chk: job started while the tree sequencer is not idle");

  // RAM: slot reservations keep user reads and writes apart.
  a_ram_rw :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(ram_usr_rd && ram_usr_wr && (ram_usr_rd_addr == ram_usr_wr_addr)))
  else $error("hce_cts_tree_chk: user read and write of one RAM word in one cycle");

  // One error report per job.
  a_err_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cts_ctrl_err_o |-> !err_sent_q)
  else $error("hce_cts_tree_chk: second error report in one job");

endmodule
