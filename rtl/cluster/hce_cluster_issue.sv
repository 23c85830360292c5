// hce_cluster_issue: core-command and squeeze-command issue of one core cluster.
// Function : grants one core command per cycle into the command register: lane 0's own
//            command (INIT, DIGEST, PERMUTE, CLEAR), then lane 1's, then a CORE_BLOCK with the
//            lane mask of the ready lanes (all absorbing lanes together, or whatever is ready
//            once the core would idle; a CHAIN/TREE block waits for a partner lane whose
//            CHAIN/TREE pass is joining). Two SHA-224/256 CORE_INITs with mid, one per lane,
//            requested together go as one command (lane mask 2'b11). A DIGEST loads its
//            squeeze command into the squeeze
//            register with it. Records the lane masks of issued blocks (bb_taken to the
//            padding unit's per-lane take), the lanes of the squeeze commands in flight (done
//            to the lane, drop of a killed lane's words) and the halves of pending CORE_CLEARs
//            (padding holds). While the save/restore engine asks for the core nothing is
//            granted; core_idle_o tells it when the core has drained.
// Latency  : a grant in cycle t puts the command on the core port in t+1.
// Handshake: valid/ready on the core and squeeze command registers; lane requests are
//            levels that the lane control holds until granted.
module hce_cluster_issue
  import hce_pkg::*;
(
    input  logic                      clk_i,                  // eclk
    input  logic                      rst_ni,                 // active low
    // Lane requests
    input  logic          [LANES-1:0] lane_req_i,             // own command wanted
    input  hce_core_cmd_t [LANES-1:0] lane_cmd_i,             // ... the command
    input  logic          [LANES-1:0] lane_digest_i,          // ... a DIGEST
    input  hce_sqz_cmd_t  [LANES-1:0] lane_sqz_cmd_i,         // ... its squeeze command
    output logic          [LANES-1:0] lane_gnt_o,             // own command granted
    input  logic          [LANES-1:0] lane_absorbing_i,       // lane takes blocks
    input  logic          [LANES-1:0] lane_joining_i,         // lane's next pass comes
    input  logic          [LANES-1:0] lane_waits_i,           // lane's block may wait
    input  hce_alg_e      [LANES-1:0] lane_alg_i,             // lane's algorithm
    input  logic          [LANES-1:0] lane_drop_i,            // lane killed: drop words
    output logic          [LANES-1:0] lane_blk_gnt_o,         // lane in a granted block
    output logic          [LANES-1:0] lane_untaken_o,         // block not yet captured
    output logic          [LANES-1:0] lane_sqz_idle_o,        // no squeeze cmd in flight
    input  logic          [LANES-1:0] lane_pad_wait_i,        // hold the lane's padding
    // Save/restore engine
    input  logic                      ctx_core_req_i,         // engine wants the core
    output logic                      core_idle_o,            // core drained
    // Padding unit
    input  logic          [LANES-1:0] pad_blk_ready_i,        // lane's block complete
    output logic          [LANES-1:0] ctrl_pad_taken_o,       // lane's block captured
    output logic          [LANES-1:0] ctrl_pad_hold_o,        // lane's half in use
    // Unified core
    output logic                      ctrl_core_cmd_valid_o,  // command offered
    input  logic                      core_ctrl_cmd_ready_i,  // command taken
    output hce_core_cmd_t             ctrl_core_cmd_o,        // command
    input  logic                      core_ctrl_bb_taken_i,   // buffer captured
    input  logic                      core_ctrl_busy_i,       // core working
    // Squeeze
    output logic                      ctrl_sqz_cmd_valid_o,   // command offered
    input  logic                      sqz_ctrl_cmd_ready_i,   // command taken
    output hce_sqz_cmd_t              ctrl_sqz_cmd_o,         // command
    input  logic                      sqz_ctrl_done_i,        // command output
    output logic                      ctrl_out_sqz_drop_o     // drop its words
);

  localparam int unsigned SQZ_OUT_W = 2;  // squeeze commands in flight per lane: 0..2
  localparam logic [SQZ_OUT_W-1:0] SQZ_OUT_MAX = 2'd2;
  localparam int unsigned ORDER_DEPTH = 4;  // squeeze commands in flight, both lanes
  localparam int unsigned ORDER_COUNT_W = $clog2(ORDER_DEPTH + 1);
  localparam logic [ORDER_COUNT_W-1:0] ORDER_COUNT_MAX = ORDER_COUNT_W'(ORDER_DEPTH);

  logic [LANES-1:0] untaken_q;  // a CORE_BLOCK with this lane waits for its bb_taken
  logic [LANES-1:0] untaken_d;
  logic [LANES-1:0][SQZ_OUT_W-1:0] sqz_out_q;
  logic [LANES-1:0][SQZ_OUT_W-1:0] sqz_out_d;
  logic [LANES-1:0] req;
  logic [LANES-1:0] blk_rdy;
  logic core_idle;
  logic join_hold;
  logic join_wait;
  logic [LANES-1:0] mid_init;
  logic init_pair;
  hce_core_cmd_t init_pair_cmd;
  logic block_req;
  hce_core_cmd_t block_cmd;
  logic core_cmd_valid_q;
  hce_core_cmd_t core_cmd_q;
  logic core_xfer_q;
  logic core_free;
  logic sqz_free;
  logic core_load;
  logic [LANES-1:0] lane_gnt;
  logic block_gnt;
  hce_core_cmd_t core_cmd_next;
  logic [LANES-1:0] clear_reg;  // halves the CORE_CLEAR in the command register will zero
  logic [LANES-1:0] clear_core_q;  // ... the one the core has queued and not yet started
  logic [LANES-1:0] clear_core_d;
  logic [LANES-1:0] clear_pend;
  logic wide0;
  logic core_xfer_now;
  logic blk_fifo_in_ready;
  logic blk_fifo_valid;
  logic [LANES-1:0] blk_fifo_head;
  logic [$clog2(LANES+1)-1:0] blk_fifo_count;
  logic sqz_cmd_valid_q;
  hce_sqz_cmd_t sqz_cmd_q;
  logic sqz_load;
  logic [LANES-1:0] sqz_done_lane;
  logic order_in_ready;
  logic order_valid;
  logic order_head;
  logic [ORDER_COUNT_W-1:0] order_count;

  // -----------------------------------------------------------------------------------------
  // Requests and grant
  // -----------------------------------------------------------------------------------------
  assign sqz_free  = !sqz_cmd_valid_q || sqz_ctrl_cmd_ready_i;
  assign core_free = (!core_cmd_valid_q || core_ctrl_cmd_ready_i) && !ctx_core_req_i;

  // A DIGEST also needs room for its squeeze command.
  for (genvar l = 0; l < LANES; l++) begin : gen_req
    assign req[l] = lane_req_i[l] && (!lane_digest_i[l] || (sqz_free &&
        (order_count < ORDER_COUNT_MAX) && (sqz_out_q[l] < SQZ_OUT_MAX)));
    assign blk_rdy[l] = lane_absorbing_i[l] && pad_blk_ready_i[l] && !untaken_q[l];
  end

  // Lockstep: all absorbing lanes together, or whatever is ready when the core would idle.
  // Join rule: when every ready lane runs CHAIN/TREE passes (lane_waits_i), the block waits,
  // with the core idle, for as long as a partner lane runs a CHAIN/TREE pass whose block is
  // still to come (the partner joining between passes, or absorbing its pass with the block
  // not yet ready), so the two lanes of a pair of CHAIN or TREE jobs issue each step's block
  // together. Every such wait ends: the partner's pass needs nothing from the waiting lane (its
  // restore, padding, pass descriptor and feedback need the core idle or nothing of it). A
  // lane of a HASH or HMAC job never holds a block and a HASH job's block never waits.
  assign core_idle = !core_ctrl_busy_i && !core_cmd_valid_q && !core_xfer_q;
  assign join_hold = (lane_waits_i & (lane_joining_i | lane_absorbing_i) & ~blk_rdy) != '0;
  assign join_wait = (blk_rdy & ~lane_waits_i) == '0;
  assign block_req   = (blk_rdy != '0) && ((blk_rdy == (lane_absorbing_i | lane_joining_i)) ||
      (core_idle && !(join_hold && join_wait)));
  assign core_idle_o = core_idle;

  // Both lanes' SHA-224/256 CORE_INITs from the midstate (CHAIN/TREE passes) in one cycle:
  // one command with both lanes (each half loads its own M and applies its own patch).
  for (genvar l = 0; l < LANES; l++) begin : gen_mid_init
    assign mid_init[l] = req[l] && !lane_digest_i[l] && (lane_cmd_i[l].op == CORE_INIT) &&
        lane_cmd_i[l].mid && alg_is_sha256_family(
        lane_cmd_i[l].alg
    );
  end

  assign init_pair = (mid_init == '1);

  always_comb begin
    init_pair_cmd           = lane_cmd_i[0];
    init_pair_cmd.lane_mask = '1;
  end

  always_comb begin
    block_cmd           = '0;
    block_cmd.op        = CORE_BLOCK;
    block_cmd.lane_mask = blk_rdy;
    block_cmd.alg       = blk_rdy[0] ? lane_alg_i[0] : lane_alg_i[1];
  end

  // Fixed priority: lane 0's own command, lane 1's, then the block.
  always_comb begin
    lane_gnt  = '0;
    block_gnt = 1'b0;
    if (core_free) begin
      if (init_pair) begin
        lane_gnt = '1;
      end else if (req[0]) begin
        lane_gnt[0] = 1'b1;
      end else if (req[1]) begin
        lane_gnt[1] = 1'b1;
      end else if (block_req) begin
        block_gnt = 1'b1;
      end
    end
  end

  assign lane_gnt_o = lane_gnt;
  assign lane_blk_gnt_o = block_gnt ? blk_rdy : '0;
  assign core_load = (lane_gnt != '0) || block_gnt;
  assign core_cmd_next = (lane_gnt == '1) ? init_pair_cmd : lane_gnt[0] ? lane_cmd_i[0] :
      lane_gnt[1] ? lane_cmd_i[1] : block_cmd;
  assign sqz_load = |(lane_gnt & lane_digest_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_cmd_valid_q <= 1'b0;
      core_xfer_q      <= 1'b0;
      sqz_cmd_valid_q  <= 1'b0;
    end else begin
      core_xfer_q <= core_cmd_valid_q && core_ctrl_cmd_ready_i;
      if (core_load) begin
        core_cmd_valid_q <= 1'b1;
      end else if (core_ctrl_cmd_ready_i) begin
        core_cmd_valid_q <= 1'b0;
      end
      if (sqz_load) begin
        sqz_cmd_valid_q <= 1'b1;
      end else if (sqz_ctrl_cmd_ready_i) begin
        sqz_cmd_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (core_load) begin
      core_cmd_q <= core_cmd_next;
    end
    if (sqz_load) begin
      sqz_cmd_q <= lane_gnt[1] ? lane_sqz_cmd_i[1] : lane_sqz_cmd_i[0];
    end
  end

  assign ctrl_core_cmd_valid_o = core_cmd_valid_q;
  assign ctrl_core_cmd_o       = core_cmd_q;
  assign ctrl_sqz_cmd_valid_o  = sqz_cmd_valid_q;
  assign ctrl_sqz_cmd_o        = sqz_cmd_q;

  // -----------------------------------------------------------------------------------------
  // Block order: lane masks of issued CORE_BLOCKs until the core captures each
  // -----------------------------------------------------------------------------------------
  hce_sync_fifo #(
      .WIDTH(LANES),
      .DEPTH(LANES)
  ) u_blk_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (block_gnt),
      .in_ready_o (blk_fifo_in_ready),
      .in_data_i  (blk_rdy),
      .out_valid_o(blk_fifo_valid),
      .out_ready_i(core_ctrl_bb_taken_i),
      .out_data_o (blk_fifo_head),
      .count_o    (blk_fifo_count)
  );

  assign ctrl_pad_taken_o = (core_ctrl_bb_taken_i && blk_fifo_valid) ? blk_fifo_head : '0;

  // No padding write may land in a half that a CORE_CLEAR still to run would zero (the clear
  // wins over a write in its start cycle). A clear is pending while it sits in the command
  // register, then while it sits in the core's one-entry queue: it has started once the core
  // accepts the next command (the queue entry was free or starting) or the core is idle. The
  // lane that sent the clear has ended its job, so its next job starts, and writes, only after
  // the clear is in the command register.
  assign clear_reg = (core_cmd_valid_q && (core_cmd_q.op == CORE_CLEAR)) ?
      core_cmd_q.lane_mask : '0;
  assign core_xfer_now = core_cmd_valid_q && core_ctrl_cmd_ready_i;

  always_comb begin
    clear_core_d = clear_core_q;
    if (core_xfer_now) begin
      clear_core_d = clear_reg;
    end else if (core_idle) begin
      clear_core_d = '0;
    end
  end

  assign clear_pend = clear_reg | clear_core_q;

  // A lane's padding waits while a CORE_BLOCK that holds its half is not yet captured, a
  // CORE_CLEAR still to run would zero it, or the lane control holds it (restore). A 64-bit or
  // Keccak job on lane 0 writes both halves, so it also waits for lane 1's block or clear.
  assign wide0 = !alg_is_sha256_family(lane_alg_i[0]);
  assign ctrl_pad_hold_o[0] = untaken_q[0] || clear_pend[0] || lane_pad_wait_i[0] ||
      (wide0 && (untaken_q[1] || clear_pend[1]));
  assign ctrl_pad_hold_o[1] = untaken_q[1] || clear_pend[1] || lane_pad_wait_i[1];

  always_comb begin
    untaken_d = untaken_q & ~ctrl_pad_taken_o;
    if (block_gnt) begin
      untaken_d = untaken_d | blk_rdy;
    end
  end

  assign lane_untaken_o = untaken_q;

  // -----------------------------------------------------------------------------------------
  // Squeeze order: the lane of every squeeze command in flight, popped on done
  // -----------------------------------------------------------------------------------------
  hce_sync_fifo #(
      .WIDTH(LANE_ID_W),
      .DEPTH(ORDER_DEPTH)
  ) u_order_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (sqz_load),
      .in_ready_o (order_in_ready),
      .in_data_i  (lane_gnt[1]),
      .out_valid_o(order_valid),
      .out_ready_i(sqz_ctrl_done_i),
      .out_data_o (order_head),
      .count_o    (order_count)
  );

  assign sqz_done_lane = (sqz_ctrl_done_i && order_valid) ? (LANES'(1) << order_head) : '0;
  // Words of a killed lane are dropped from the kill cycle on.
  assign ctrl_out_sqz_drop_o = order_valid && lane_drop_i[order_head];

  for (genvar l = 0; l < LANES; l++) begin : gen_sqz_out
    always_comb begin
      sqz_out_d[l] = sqz_out_q[l];
      if (lane_gnt[l] && lane_digest_i[l]) begin
        sqz_out_d[l] = sqz_out_d[l] + 1'b1;
      end
      if (sqz_done_lane[l]) begin
        sqz_out_d[l] = sqz_out_d[l] - 1'b1;
      end
    end
    assign lane_sqz_idle_o[l] = (sqz_out_q[l] == '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      untaken_q    <= '0;
      sqz_out_q    <= '0;
      clear_core_q <= '0;
    end else begin
      untaken_q    <= untaken_d;
      sqz_out_q    <= sqz_out_d;
      clear_core_q <= clear_core_d;
    end
  end

endmodule
