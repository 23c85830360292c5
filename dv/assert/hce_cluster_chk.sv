// hce_cluster_chk: protocol and padding checker of one core cluster (concurrent SVA).
// Function : handshake hold and payload stability on the job, read-command, per-lane read
//            data, output, core-command, squeeze-command and status channels; the lane rules
//            of job acceptance; output bursts of one job only; parity events naming a
//            state-bank lane; and the padding invariants:
//            no block-buffer write into a lane half after its block is complete and before
//            the core captured it, no capture in the cycle of a write into the block's
//            half, every bb_taken matches an issued CORE_BLOCK, a ready block
//            stays ready until it is taken or flushed, block indexes inside the buffer; no
//            port active at an edge the idle clock gate closes.
// Latency  : properties sampled at the rising edge of clk_i; disabled in reset.
// Handshake: observes only. Bound into hce_cluster by hce_cluster_bind (ports connect by name
//            to the cluster's ports and internal nets).
module hce_cluster_chk
  import hce_pkg::*;
  import hce_cluster_pkg::*;
#(
    parameter int unsigned AXI_DATA_W = 128
) (
    input logic                                       clk_i,                  // eclk
    input logic                                       rst_ni,                 // active low
    // Cluster ports
    input logic                                       job_valid_i,            // job channel
    input logic                                       job_ready_o,            // job channel
    input hce_core_job_t                              job_i,                  // job channel
    input logic           [LANES-1:0]                 lane_busy_o,            // lane has a job
    input logic           [LANES-1:0]                 lane_sha256_o,          // lane runs SHA-256
    input logic                                       rd_cmd_valid_o,         // read commands
    input logic                                       rd_cmd_ready_i,         // read commands
    input hce_rd_cmd_t                                rd_cmd_o,               // read commands
    input logic           [LANES-1:0]                 rd_valid_i,             // read data
    input logic           [LANES-1:0]                 rd_ready_o,             // read data
    input hce_rd_meta_t   [LANES-1:0]                 rd_meta_i,              // read data
    input logic           [LANES-1:0][AXI_DATA_W-1:0] rd_data_i,              // read data
    input logic                                       out_valid_o,            // output words
    input logic                                       out_ready_i,            // output words
    input hce_out_word_t                              out_o,                  // output words
    input hce_ecc_evt_t                               par_evt_o,              // parity event
    input logic                                       ctx_req_valid_o,        // context store
    input logic                                       ctx_req_ready_i,        // context store
    input hce_ctx_req_t                               ctx_req_o,              // context store
    input logic                                       ctx_pad_rs_valid,       // restore write
    input hce_pad_rs_t                                ctx_pad_rs,             // restore write
    input logic           [LANES-1:0]                 lane_pad_wait,          // lane restoring
    // Internal nets
    input logic                                       ctrl_core_cmd_valid,    // core commands
    input logic                                       core_ctrl_cmd_ready,    // core commands
    input hce_core_cmd_t                              ctrl_core_cmd,          // core commands
    input logic                                       core_ctrl_bb_taken,     // buffer captured
    input logic                                       pad_core_bb_wr_valid,   // buffer write
    input hce_bb_wr_t                                 pad_core_bb_wr,         // buffer write
    input logic           [LANES-1:0]                 pad_ctrl_blk_ready,     // block complete
    input logic           [LANES-1:0]                 ctrl_pad_taken,         // block captured
    input logic           [LANES-1:0]                 ctrl_pad_flush,         // lane flushed
    input logic           [LANES-1:0]                 ctrl_pad_hold,          // half in use
    input logic           [LANES-1:0]                 ctrl_seq_start,         // lane start
    input logic           [LANES-1:0]                 ctrl_pad_start,         // lane start
    input logic           [LANES-1:0]                 seq_ctrl_idle,          // sequencer idle
    input logic                                       ctrl_sqz_cmd_valid,     // squeeze commands
    input logic                                       sqz_ctrl_cmd_ready,     // squeeze commands
    input hce_sqz_cmd_t                               ctrl_sqz_cmd,           // squeeze commands
    input logic           [LANES-1:0]                 ctrl_out_status_valid,  // status words
    input logic           [LANES-1:0]                 out_ctrl_status_ready,  // status words
    input hce_out_word_t  [LANES-1:0]                 ctrl_out_status,        // status words
    // Key-store port and key words
    input logic                                       key_req_valid_o,        // key requests
    input logic                                       key_req_ready_i,        // key requests
    input hce_key_req_t                               key_req_o,              // key requests
    input logic                                       key_beat_valid_i,       // key beats
    input logic                                       key_beat_ready_o,       // key beats
    input hce_key_beat_t                              key_beat_i,             // key beats
    input logic                                       key_pad_valid,          // key words
    input logic                                       key_pad_ready,          // key words
    input hce_key_word_t                              key_pad_word,           // key words
    // Chain and tree sequencer channels
    input logic           [LANES-1:0]                 cts_ctrl_pass_valid,    // pass descriptors
    input logic           [LANES-1:0]                 ctrl_cts_pass_ready,    // pass descriptors
    input hce_cts_pass_t  [LANES-1:0]                 cts_ctrl_pass,          // pass descriptors
    input logic           [LANES-1:0]                 cts_pad_valid,          // pass messages
    input logic           [LANES-1:0]                 cts_pad_ready,          // pass messages
    input hce_byte_word_t [LANES-1:0]                 cts_pad_word,           // pass messages
    input logic           [LANES-1:0]                 fb_cts_valid,           // feedback words
    input logic           [LANES-1:0]                 cts_fb_ready,           // feedback words
    input hce_out_word_t                              sqz_out_word,           // feedback words
    input logic                                       cts_out_valid,          // tree output
    input logic                                       cts_out_ready,          // tree output
    input hce_out_word_t                              cts_out_word,           // tree output
    input logic           [LANES-1:0]                 ctrl_pad_src_cts,       // message source
    input logic           [LANES-1:0]                 ctrl_cts_kill,          // cts job ends
    input logic           [LANES-1:0]                 lane_drop,              // lane killed
    // Idle clock gating
    input logic                                       cg_gated_o,             // edge gated
    input logic                                       ctx_rsp_valid_i,        // context answer
    input logic                                       key_rsp_valid_i         // key answer
);

  localparam int unsigned BLK_CNT_W = 3;

  // -----------------------------------------------------------------------------------------
  // Handshakes
  // -----------------------------------------------------------------------------------------
  hce_hs_chk #(
      .WIDTH($bits(hce_core_job_t))
  ) u_job_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(job_valid_i),
      .ready_i(job_ready_o),
      .data_i (job_i)
  );

  hce_hs_chk #(
      .WIDTH($bits(hce_rd_cmd_t))
  ) u_rd_cmd_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(rd_cmd_valid_o),
      .ready_i(rd_cmd_ready_i),
      .data_i (rd_cmd_o)
  );

  for (genvar l = 0; l < LANES; l++) begin : gen_rd_hs
    hce_hs_chk #(
        .WIDTH($bits(hce_rd_meta_t) + AXI_DATA_W)
    ) u_rd_hs (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(rd_valid_i[l]),
        .ready_i(rd_ready_o[l]),
        .data_i ({rd_meta_i[l], rd_data_i[l]})
    );
  end

  hce_hs_chk #(
      .WIDTH($bits(hce_out_word_t))
  ) u_out_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(out_valid_o),
      .ready_i(out_ready_i),
      .data_i (out_o)
  );

  hce_hs_chk #(
      .WIDTH($bits(hce_core_cmd_t))
  ) u_core_cmd_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(ctrl_core_cmd_valid),
      .ready_i(core_ctrl_cmd_ready),
      .data_i (ctrl_core_cmd)
  );

  hce_hs_chk #(
      .WIDTH($bits(hce_sqz_cmd_t))
  ) u_sqz_cmd_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(ctrl_sqz_cmd_valid),
      .ready_i(sqz_ctrl_cmd_ready),
      .data_i (ctrl_sqz_cmd)
  );

  for (genvar l = 0; l < LANES; l++) begin : gen_status_hs
    hce_hs_chk #(
        .WIDTH($bits(hce_out_word_t))
    ) u_status_hs (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(ctrl_out_status_valid[l]),
        .ready_i(out_ctrl_status_ready[l]),
        .data_i (ctrl_out_status[l])
    );
  end

  hce_onehot_chk #(
      .N(LANES)
  ) u_status_ready_onehot (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b0),
      .vec_i (out_ctrl_status_ready)
  );

  hce_onehot_chk #(
      .N(LANES)
  ) u_seq_start_onehot (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b0),
      .vec_i (ctrl_seq_start)
  );

  // -----------------------------------------------------------------------------------------
  // Job acceptance rules and payload ranges
  // -----------------------------------------------------------------------------------------
  logic job_xfer;
  logic job_sha256;
  hce_tree_params_t job_tp;
  assign job_xfer = job_valid_i && job_ready_o;
  assign job_tp = hce_tree_params_t'(job_i.params);
  // The pairing class: SHA-224/256 HASH, HMAC and CHAIN jobs and TREE jobs of fewer than
  // TREE_PAIR_LEAVES leaves (a larger TREE job has the whole core and runs on both lanes).
  assign job_sha256 = alg_is_sha256_family(
      job_i.alg
  ) && ((job_i.op != OP_TREE) || (job_tp.leaf_count < 16'(TREE_PAIR_LEAVES)));

  a_job_wide_lane0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_valid_i && !job_sha256 |-> job_i.lane == '0)
  else $error("hce_cluster_chk: 64-bit or Keccak job offered on lane 1");

  a_job_wide_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_xfer && !job_sha256 |-> lane_busy_o == '0)
  else $error("hce_cluster_chk: 64-bit or Keccak job accepted while a lane is busy");

  a_job_sha256_pair :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_xfer && job_sha256 |-> !lane_busy_o[job_i.lane] &&
      (!lane_busy_o[!job_i.lane] || lane_sha256_o[!job_i.lane]))
  else $error("hce_cluster_chk: SHA-224/256 job accepted against the lane rules");

  a_rd_cmd_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_cmd_valid_o |-> rd_cmd_o.len != '0)
  else $error("hce_cluster_chk: zero-length read command");

  a_out_nbytes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && (out_o.kind == OUT_DATA) |-> (out_o.nbytes >= 4'd1) && (out_o.nbytes <= 4'd8))
  else $error("hce_cluster_chk: DATA word with a byte count outside 1..8");

  a_sqz_nbytes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctrl_sqz_cmd_valid |-> ctrl_sqz_cmd.nbytes != '0)
  else $error("hce_cluster_chk: squeeze command of zero bytes");

  a_core_cmd_mask :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctrl_core_cmd_valid |-> ctrl_core_cmd.lane_mask != '0)
  else $error("hce_cluster_chk: core command without a lane");

  // A parity event names a state-bank lane 0..24; a cycle without an event names none.
  a_par_evt_addr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (par_evt_o.corr || par_evt_o.uncorr) ? (par_evt_o.addr < 16'(STATE_WORDS)) :
      (par_evt_o.addr == '0))
  else $error("hce_cluster_chk: parity event without a state-bank lane, or an idle one with one");

  // An open output burst (DATA words up to burst_end) carries one job only.
  logic                burst_open_q;
  logic [JOB_ID_W-1:0] burst_job_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_open_q <= 1'b0;
      burst_job_q  <= '0;
    end else if (out_valid_o && out_ready_i) begin
      burst_open_q <= (out_o.kind == OUT_DATA) && !out_o.burst_end;
      burst_job_q  <= out_o.job_id;
    end
  end

  a_burst_one_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && burst_open_q |-> out_o.job_id == burst_job_q)
  else $error("hce_cluster_chk: output burst mixes two jobs");

  // -----------------------------------------------------------------------------------------
  // Padding invariants
  // -----------------------------------------------------------------------------------------
  // Words 0..20 (64-bit and Keccak words, both halves), or a SHA-224/256 schedule-word pair
  // (index 24..31) of one lane's half.
  a_bb_idx :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pad_core_bb_wr_valid |-> (pad_core_bb_wr.idx[4:3] == 2'b11) ?
      (pad_core_bb_wr.half_mask inside {2'b01, 2'b10}) :
      ((pad_core_bb_wr.idx < 5'(BLK_WORDS)) && (pad_core_bb_wr.half_mask == 2'b11)))
  else $error("hce_cluster_chk: block-buffer write outside the buffer or with the wrong halves");

  logic [LANES-1:0] blk_ready_q;
  logic rs_word_q;  // the buffer write of this cycle is a restore word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blk_ready_q <= '0;
      rs_word_q   <= 1'b0;
    end else begin
      blk_ready_q <= pad_ctrl_blk_ready;
      rs_word_q   <= ctx_pad_rs_valid && (ctx_pad_rs.kind == PAD_RS_WORD);
    end
  end

  // Restore writes go only to a lane whose padding is held for its restore.
  a_rs_lane_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctx_pad_rs_valid |-> lane_pad_wait[ctx_pad_rs.lane])
  else $error("hce_cluster_chk: restore write into a padding lane that is not restoring");

  hce_hs_chk #(
      .WIDTH($bits(hce_ctx_req_t))
  ) u_ctx_req_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(ctx_req_valid_o),
      .ready_i(ctx_req_ready_i),
      .data_i (ctx_req_o)
  );

  a_ctx_req_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctx_req_valid_o |-> (ctx_req_o.op inside {CTX_OP_READ, CTX_OP_WRITE}) &&
      (32'(ctx_req_o.widx) < CTX_W_USED) && (!ctx_req_o.set_valid ||
      ((ctx_req_o.op == CTX_OP_WRITE) && (ctx_req_o.widx == CTX_WIDX_W'(CTX_W_META)))))
  else $error("hce_cluster_chk: context request outside the slot layout");

  for (genvar l = 0; l < LANES; l++) begin : gen_lane
    // Block ready rises in the cycle of the block's last write; no write follows it until the
    // block is captured.
    a_no_write_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pad_core_bb_wr_valid && pad_core_bb_wr.half_mask[l] && !rs_word_q |->
        !blk_ready_q[l] && !ctrl_pad_hold[l])
    else $error("hce_cluster_chk: write into a lane half whose block is not yet captured");

    // The core captures a lane's block only after its last write has landed: no write into
    // the half in the capture cycle (the next block's first write comes two cycles later).
    a_capture_after_write :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ctrl_pad_taken[l] |-> !(pad_core_bb_wr_valid && pad_core_bb_wr.half_mask[l]))
    else $error("hce_cluster_chk: block captured in the cycle of a write into its half");

    a_ready_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pad_ctrl_blk_ready[l] && !ctrl_pad_taken[l] && !ctrl_pad_flush[l] |=>
        pad_ctrl_blk_ready[l])
    else $error("hce_cluster_chk: block ready dropped before it was taken");

    // A HASH part starts its sequencer and padding unit together; every other padding start
    // (MAC after the key answer, HMAC outer pass, CHAIN/TREE pass) is one of a running job.
    a_start_pair :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ctrl_seq_start[l] && (job_i.op == OP_HASH) |-> ctrl_pad_start[l])
    else $error("hce_cluster_chk: HASH part started its sequencer without its padding");

    a_start_late :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ctrl_pad_start[l] && !ctrl_seq_start[l] |-> lane_busy_o[l])
    else $error("hce_cluster_chk: padding start on a lane without a job");

    // A bb_patch pass (SHA-224/256 CHAIN step after the first) starts no padding: the core
    // patches the lane's block-buffer image, which the padding unit must not touch.
    a_bb_patch_no_pad :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cts_ctrl_pass_valid[l] && ctrl_cts_pass_ready[l] && cts_ctrl_pass[l].bb_patch |->
        !ctrl_pad_start[l])
    else $error("hce_cluster_chk: padding start with a bb_patch pass");

    // Chain and tree sequencer channels of the lane. A kill lowers the offered pass, message
    // and feedback words without a transfer (interface contract): the hold checks skip the
    // cycle of the lane's kill.
    logic cts_hs_rst_n;
    logic fb_hs_rst_n;
    assign cts_hs_rst_n = rst_ni && !ctrl_cts_kill[l];
    assign fb_hs_rst_n  = rst_ni && !lane_drop[l];

    hce_hs_chk #(
        .WIDTH($bits(hce_cts_pass_t))
    ) u_pass_hs (
        .clk_i  (clk_i),
        .rst_ni (cts_hs_rst_n),
        .valid_i(cts_ctrl_pass_valid[l]),
        .ready_i(ctrl_cts_pass_ready[l]),
        .data_i (cts_ctrl_pass[l])
    );

    hce_hs_chk #(
        .WIDTH($bits(hce_byte_word_t))
    ) u_cts_pad_hs (
        .clk_i  (clk_i),
        .rst_ni (cts_hs_rst_n),
        .valid_i(cts_pad_valid[l]),
        .ready_i(cts_pad_ready[l]),
        .data_i (cts_pad_word[l])
    );

    hce_hs_chk #(
        .WIDTH($bits(hce_out_word_t))
    ) u_fb_hs (
        .clk_i  (clk_i),
        .rst_ni (fb_hs_rst_n),
        .valid_i(fb_cts_valid[l]),
        .ready_i(cts_fb_ready[l]),
        .data_i (sqz_out_word)
    );

    // The padding unit takes the cts's words only on a lane that selects them.
    a_cts_pad_sel :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cts_pad_valid[l] && cts_pad_ready[l] |-> ctrl_pad_src_cts[l])
    else $error("hce_cluster_chk: cts message word taken by a lane that selects the sequencer");

    a_pass_msg_len :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cts_ctrl_pass_valid[l] |-> cts_ctrl_pass[l].msg_len != '0)
    else $error("hce_cluster_chk: pass descriptor with an empty message");

    // The sequencer's start takes part in the command arbitration of its own cycle, which is
    // only sound on an idle lane (nothing pending, every issued command's beats in).
    a_start_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ctrl_seq_start[l] |-> seq_ctrl_idle[l])
    else $error("hce_cluster_chk: sequencer lane started while not idle");
  end

  // Every bb_taken captures an issued and not yet captured CORE_BLOCK (at most one per lane).
  logic [BLK_CNT_W-1:0] blk_issued_q;
  logic                 blk_issue;
  assign blk_issue = ctrl_core_cmd_valid && core_ctrl_cmd_ready && (ctrl_core_cmd.op == CORE_BLOCK);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blk_issued_q <= '0;
    end else begin
      blk_issued_q <= blk_issued_q + BLK_CNT_W'(blk_issue) - BLK_CNT_W'(core_ctrl_bb_taken);
    end
  end

  a_taken_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      core_ctrl_bb_taken |-> (blk_issued_q != '0) || blk_issue)
  else $error("hce_cluster_chk: bb_taken without an issued CORE_BLOCK");

  a_blocks_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) blk_issued_q <= BLK_CNT_W'(LANES))
  else $error("hce_cluster_chk: more CORE_BLOCKs in flight than lanes");

  // -----------------------------------------------------------------------------------------
  // Key-store port, key words, tree output and the output register's source select
  // -----------------------------------------------------------------------------------------
  hce_hs_chk #(
      .WIDTH($bits(hce_key_req_t))
  ) u_key_req_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(key_req_valid_o),
      .ready_i(key_req_ready_i),
      .data_i (key_req_o)
  );

  hce_hs_chk #(
      .WIDTH($bits(hce_key_beat_t))
  ) u_key_beat_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(key_beat_valid_i),
      .ready_i(key_beat_ready_o),
      .data_i (key_beat_i)
  );

  // Key words of a lane that is killed are dropped instead of offered.
  logic key_pad_hs_rst_n;
  assign key_pad_hs_rst_n = rst_ni && (ctrl_pad_flush == '0);

  hce_hs_chk #(
      .WIDTH($bits(hce_key_word_t))
  ) u_key_pad_hs (
      .clk_i  (clk_i),
      .rst_ni (key_pad_hs_rst_n),
      .valid_i(key_pad_valid),
      .ready_i(key_pad_ready),
      .data_i (key_pad_word)
  );

  hce_hs_chk #(
      .WIDTH($bits(hce_out_word_t))
  ) u_cts_out_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(cts_out_valid),
      .ready_i(cts_out_ready),
      .data_i (cts_out_word)
  );

  // A key request names a lane of the core; a key word reaches the padding unit only for a
  // lane with a job.
  a_key_pad_lane :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      key_pad_valid |-> lane_busy_o[key_pad_word.lane])
  else $error("hce_cluster_chk: key word for a lane without a job");

  a_key_beat_bytes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      key_beat_valid_i |-> (key_beat_i.nbytes >= 4'd1) && (key_beat_i.nbytes <= 4'd8))
  else $error("hce_cluster_chk: key beat with a byte count outside 1..8");

  // Idle clock gating: at a gated edge no port offers or takes anything (every input valid
  // wakes the cluster, every output valid is low while it is idle), and no lane has a job.
  a_cg_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cg_gated_o |-> !job_valid_i && !rd_cmd_valid_o && (rd_valid_i == '0) && !out_valid_o &&
      !ctx_req_valid_o && !ctx_rsp_valid_i && !key_req_valid_o && !key_rsp_valid_i &&
      !key_beat_valid_i && (lane_busy_o == '0))
  else $error("hce_cluster_chk: a port is active at a gated edge");

endmodule
