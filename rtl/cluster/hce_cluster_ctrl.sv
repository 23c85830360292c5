// hce_cluster_ctrl: job control of one core cluster (two lanes).
// Function : accepts jobs per lane (SHA-224/256 on either lane, two in lockstep; every other
//            algorithm on lane 0 with both lanes idle), starts the sequencer and the padding
//            unit, and sequences the core: CORE_INIT, CORE_BLOCK with the lanes whose blocks
//            are in the buffer, then per output chunk CORE_DIGEST with its squeeze command
//            (XOF: CORE_PERMUTE between chunks, overlapped with the previous chunk's drain),
//            CORE_CLEAR, and the STATUS word after the job's last squeeze command. A lane
//            that finishes leaves the lockstep; a lane that starts joins at a block boundary.
//            Abort, poison and state-bank parity end only their lane's job: its read data is
//            drained, its padding flushed, its pending squeeze words dropped.
// Latency  : a job starts the sequencer and padding unit in its accept cycle; a kill acts one
//            cycle after its event; every command and each lane's status word leave from
//            registers (one status register per lane).
// Handshake: valid/ready on the job, core command, squeeze command and per-lane status.
//            CORE_BLOCK issues when every absorbing lane has its block ready, or when one lane
//            has and the core is idle (a lane that lags does not hold the other forever).
module hce_cluster_ctrl
  import hce_pkg::*;
  import hce_cluster_pkg::*;
(
    input  logic                                       clk_i,                    // eclk
    input  logic                                       rst_ni,                   // active low
    // Jobs from the dispatcher
    input  logic                                       job_valid_i,              // job offered
    output logic                                       job_ready_o,              // job taken
    input  hce_core_job_t                              job_i,                    // job
    output logic          [LANES-1:0]                  lane_busy_o,              // lane has a job
    output logic          [LANES-1:0]                  lane_sha256_o,            // ... SHA-224/256
    input  logic          [LANES-1:0]                  abort_i,                  // end with ABORTED
    // Sequencer
    output logic          [LANES-1:0]                  ctrl_seq_start_o,         // lane starts
    output hce_seq_job_t                               ctrl_seq_job_o,           // its segments
    output logic          [LANES-1:0]                  ctrl_seq_kill_o,          // stop and drain
    input  logic          [LANES-1:0]                  seq_ctrl_idle_i,          // lane quiet
    input  logic          [LANES-1:0]                  seq_ctrl_poison_i,        // poisoned beat
    input  logic          [LANES-1:0]                  seq_ctrl_bus_err_i,       // ... from the bus
    // Padding unit
    output logic          [LANES-1:0]                  ctrl_pad_start_o,         // lane starts
    output hce_pad_job_t                               ctrl_pad_job_o,           // its framing
    output logic          [LANES-1:0]                  ctrl_pad_flush_o,         // drop the job
    output logic          [LANES-1:0]                  ctrl_pad_taken_o,         // block captured
    output logic          [LANES-1:0]                  ctrl_pad_hold_o,          // half in use
    input  logic          [LANES-1:0]                  pad_ctrl_blk_ready_i,     // block complete
    input  logic          [LANES-1:0]                  pad_ctrl_blk_final_i,     // ... and last
    // Unified core
    output logic                                       ctrl_core_cmd_valid_o,    // command offered
    input  logic                                       core_ctrl_cmd_ready_i,    // command taken
    output hce_core_cmd_t                              ctrl_core_cmd_o,          // command
    input  logic                                       core_ctrl_bb_taken_i,     // buffer captured
    input  logic                                       core_ctrl_busy_i,         // core working
    output logic          [LANES-1:0]                  ctrl_core_abort_o,        // drop lane update
    input  logic          [LANES-1:0]                  core_ctrl_par_err_i,      // parity error
    input  logic          [LANES-1:0][            1:0] core_ctrl_par_grp_i,      // ... halves
    input  logic          [LANES-1:0][STATE_IDX_W-1:0] core_ctrl_par_lane_i,     // ... bank lane
    input  logic          [LANES-1:0]                  core_ctrl_par_multi_i,    // ... multi-group
    output hce_ecc_evt_t                               par_evt_o,                // parity event
    // Squeeze
    output logic                                       ctrl_sqz_cmd_valid_o,     // command offered
    input  logic                                       sqz_ctrl_cmd_ready_i,     // command taken
    output hce_sqz_cmd_t                               ctrl_sqz_cmd_o,           // command
    input  logic                                       sqz_ctrl_done_i,          // command output
    output logic                                       ctrl_out_sqz_drop_o,      // drop its words
    // Status words to the output mux, one register per lane
    output logic          [LANES-1:0]                  ctrl_out_status_valid_o,  // status offered
    input  logic          [LANES-1:0]                  out_ctrl_status_ready_i,  // status taken
    output hce_out_word_t [LANES-1:0]                  ctrl_out_status_o         // status words
);

  typedef enum logic [2:0] {
    LS_IDLE   = 3'd0,
    LS_ABSORB = 3'd1,  // INIT, then blocks until the final one is issued
    LS_OUTPUT = 3'd2,  // DIGEST / PERMUTE per output chunk
    LS_CLEAR  = 3'd3,  // CORE_CLEAR of the lane
    LS_STATUS = 3'd4   // wait for the squeeze and the sequencer, then the status word
  } hce_lane_state_e;

  localparam int unsigned SQZ_OUT_W = 2;  // squeeze commands in flight per lane: 0..2
  localparam logic [SQZ_OUT_W-1:0] SQZ_OUT_MAX = 2'd2;
  localparam int unsigned ORDER_DEPTH = 4;  // squeeze commands in flight, both lanes
  localparam int unsigned ORDER_COUNT_W = $clog2(ORDER_DEPTH + 1);
  localparam logic [ORDER_COUNT_W-1:0] ORDER_COUNT_MAX = ORDER_COUNT_W'(ORDER_DEPTH);

  // -----------------------------------------------------------------------------------------
  // Lane state
  // -----------------------------------------------------------------------------------------
  hce_lane_state_e [LANES-1:0] ls_q;
  hce_lane_state_e [LANES-1:0] ls_d;
  logic [LANES-1:0] init_done_q;
  logic [LANES-1:0] init_done_d;
  logic [LANES-1:0] need_permute_q;
  logic [LANES-1:0] need_permute_d;
  logic [LANES-1:0] kill_q;
  logic [LANES-1:0] kill_d;
  logic [LANES-1:0] untaken_q;  // a CORE_BLOCK with this lane waits for its bb_taken
  logic [LANES-1:0] untaken_d;
  logic [LANES-1:0][SQZ_OUT_W-1:0] sqz_out_q;
  logic [LANES-1:0][SQZ_OUT_W-1:0] sqz_out_d;
  hce_status_e [LANES-1:0] status_q;
  logic [LANES-1:0][15:0] detail_q;

  // Job fields (datapath, loaded on accept)
  logic [LANES-1:0][JOB_ID_W-1:0] job_id_q;
  hce_alg_e [LANES-1:0] alg_q;
  logic [LANES-1:0][LEN_W-1:0] out_rem_q;
  logic [LANES-1:0][7:0] rate_q;
  logic [LANES-1:0] rem_more;  // more than one rate block of output left
  logic [LANES-1:0][LEN_W-1:0] rem_after;

  // Accept
  logic job_sha256;
  logic job_lane;
  logic job_other;
  logic job_supported;
  logic job_is_cshake;
  logic [16:0] job_aux_len;
  logic [LEN_W-1:0] job_digest_len;
  logic [LEN_W-1:0] job_out_len;
  logic job_xof;
  logic job_alg_ok;
  logic job_accept;
  logic [LANES-1:0] lane_accept;

  // Kill
  logic [LANES-1:0] abort_q;
  logic [LANES-1:0] poison_q;
  logic [LANES-1:0] bus_err_q;
  logic [LANES-1:0] par_err_q;
  logic [LANES-1:0][1:0] par_grp_q;
  logic [LANES-1:0] par_multi_q;
  logic [LANES-1:0] par_hit;
  logic [LANES-1:0] kill_evt;
  hce_status_e [LANES-1:0] kill_status;
  logic [LANES-1:0][15:0] kill_detail;

  // Core command
  logic [LANES-1:0] lane_req;
  hce_core_cmd_t [LANES-1:0] lane_cmd;
  logic [LANES-1:0] lane_digest;
  logic [LANES-1:0] absorbing;
  logic [LANES-1:0] blk_rdy;
  logic core_idle;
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

  // Clear bookkeeping
  logic [LANES-1:0] clear_reg;  // halves the CORE_CLEAR in the command register will zero
  logic [LANES-1:0] clear_core_q;  // ... the one the core has queued and not yet started
  logic [LANES-1:0] clear_core_d;
  logic [LANES-1:0] clear_pend;
  logic wide0;  // lane 0 runs a 64-bit or Keccak job (both halves)
  logic core_xfer_now;

  // Block order (CORE_BLOCK lane masks not yet captured)
  logic blk_fifo_push;
  logic blk_fifo_in_ready;
  logic blk_fifo_valid;
  logic [LANES-1:0] blk_fifo_head;
  logic [$clog2(LANES+1)-1:0] blk_fifo_count;

  // Squeeze command and order
  logic sqz_cmd_valid_q;
  hce_sqz_cmd_t sqz_cmd_q;
  hce_sqz_cmd_t sqz_cmd_next;
  logic sqz_load;
  logic [LANES-1:0] sqz_done_lane;
  logic order_in_ready;
  logic order_valid;
  logic order_head;
  logic [ORDER_COUNT_W-1:0] order_count;

  // Status
  logic [LANES-1:0] status_valid_q;
  hce_out_word_t [LANES-1:0] status_word_q;
  logic [LANES-1:0] status_req;
  logic [LANES-1:0] status_gnt;

  function automatic logic [LANES-1:0] lane_mask_of(hce_alg_e alg, int unsigned lane);
    return alg_is_sha256_family(alg) ? (LANES'(1) << lane) : LANES'(1);
  endfunction

  // -----------------------------------------------------------------------------------------
  // Accept: lane rules of the interface; unsupported jobs get a status only
  // -----------------------------------------------------------------------------------------
  assign job_sha256 = alg_is_sha256_family(job_i.alg);
  assign job_lane = job_sha256 ? job_i.lane : 1'b0;
  assign job_other = !job_lane;
  assign job_is_cshake = (job_i.alg == ALG_CSHAKE128) || (job_i.alg == ALG_CSHAKE256);
  assign job_aux_len = job_is_cshake ? (17'(job_i.aux_len0) + 17'(job_i.aux_len1)) : '0;
  assign job_alg_ok = alg_valid(job_i.alg);
  assign job_supported = (job_i.op == OP_HASH) && job_alg_ok && job_i.flags.first &&
      job_i.flags.last && !job_i.flags.squeeze && !job_i.flags.xof;

  // Output length: 0 (never sent by the dispatcher) reads as the default; fixed-output modes
  // never output more than their digest.
  assign job_digest_len = LEN_W'(alg_digest_bytes(job_i.alg));
  assign job_xof = alg_is_xof(job_i.alg);
  assign job_out_len = ((job_i.out_len == '0) || (!job_xof && (job_i.out_len > job_digest_len))) ?
      job_digest_len : job_i.out_len;

  assign job_ready_o = (ls_q[job_lane] == LS_IDLE) &&
      ((ls_q[job_other] == LS_IDLE) || (job_sha256 && lane_sha256_o[job_other]));
  assign job_accept = job_valid_i && job_ready_o;
  assign lane_accept = job_accept ? (LANES'(1) << job_lane) : '0;

  assign ctrl_seq_start_o = job_supported ? lane_accept : '0;
  assign ctrl_pad_start_o = job_supported ? lane_accept : '0;

  always_comb begin
    ctrl_seq_job_o          = '0;
    ctrl_seq_job_o.job_id   = job_i.job_id;
    ctrl_seq_job_o.aux_addr = job_i.aux_addr;
    ctrl_seq_job_o.aux_len  = job_aux_len;
    ctrl_seq_job_o.src_addr = job_i.src_addr;
    ctrl_seq_job_o.src_len  = job_i.src_len;
  end

  always_comb begin
    ctrl_pad_job_o              = '0;
    ctrl_pad_job_o.alg          = job_i.alg;
    ctrl_pad_job_o.xof_plain    = job_is_cshake && (job_aux_len == '0);
    ctrl_pad_job_o.src_empty    = (job_i.src_len == '0);
    ctrl_pad_job_o.pfx.enable   = job_is_cshake && (job_aux_len != '0);
    ctrl_pad_job_o.pfx.enc_rate = 1'b1;
    ctrl_pad_job_o.pfx.enc0     = 1'b1;
    ctrl_pad_job_o.pfx.enc1     = 1'b1;
    ctrl_pad_job_o.pfx.len0     = job_i.aux_len0;
    ctrl_pad_job_o.pfx.len1     = job_i.aux_len1;
    ctrl_pad_job_o.pfx.src      = PFX_SRC_AUX;
  end

  for (genvar l = 0; l < LANES; l++) begin : gen_lane_out
    assign lane_busy_o[l]   = (ls_q[l] != LS_IDLE);
    assign lane_sha256_o[l] = (ls_q[l] != LS_IDLE) && alg_is_sha256_family(alg_q[l]);
  end

  // -----------------------------------------------------------------------------------------
  // Kill events: abort, poison, parity (the first one sets the status)
  // -----------------------------------------------------------------------------------------
  // Kill inputs are registered: they fan out to the sequencer, padding unit and core. A
  // poisoned beat is never forwarded, so the job cannot finish in the cycle this costs. An
  // abort in the cycle a lane accepts a job ends that job: the lane had no other job left
  // (lane_busy_o was low).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q <= '0;
      poison_q <= '0;
      bus_err_q <= '0;
      par_err_q <= '0;
      par_grp_q <= '0;
      par_multi_q <= '0;
    end else begin
      abort_q     <= abort_i;
      poison_q    <= seq_ctrl_poison_i;
      bus_err_q   <= seq_ctrl_bus_err_i;
      par_err_q   <= core_ctrl_par_err_i;
      par_grp_q   <= core_ctrl_par_grp_i;
      par_multi_q <= core_ctrl_par_multi_i;
    end
  end

  // The core reports per job lane: in a 64-bit or Keccak mode every parity error is lane 0's
  // (both halves belong to its job), and an aborted lane's stale blocks report nothing, so a
  // report never names the wrong job.
  for (genvar l = 0; l < LANES; l++) begin : gen_kill
    assign par_hit[l] = par_err_q[l];

    // An event ends the job until its STATUS word is loaded; after the job's last DATA word it
    // only changes the status. One registered in the cycle the STATUS word is loaded comes too
    // late (the word already holds the old status), and the lane leaves its job anyway. The
    // term has no input from the output channel, so out_ready_i never reaches the padding
    // unit, the sequencer or the core through a kill.
    assign kill_evt[l] = !kill_q[l] && (ls_q[l] != LS_IDLE) &&
        (abort_q[l] || poison_q[l] || par_hit[l]);

    // Detail of STATE_PARITY: bits 1:0 the halves seen, bit 15 set when only one parity group
    // was hit (the dispatcher may retry the job once). The bank lane goes to par_evt_o.
    always_comb begin
      kill_status[l] = ST_ABORTED;
      kill_detail[l] = '0;
      if (par_hit[l]) begin
        kill_status[l]      = ST_STATE_PARITY;
        kill_detail[l][1:0] = par_grp_q[l];
        kill_detail[l][15]  = !par_multi_q[l];
      end else if (poison_q[l]) begin
        kill_status[l] = bus_err_q[l] ? ST_DATA_BUS : ST_DATA_ECC;
      end
    end
  end

  assign ctrl_seq_kill_o   = kill_evt;
  assign ctrl_pad_flush_o  = kill_evt;
  assign ctrl_core_abort_o = kill_evt;

  // Parity event for the RAS counters (one record per cycle): corrected when a job lane saw
  // one parity group (its job is retried), uncorrectable when one saw two or more; addr is the
  // lowest state-bank lane in error of the first reporting job lane, lane 0 first.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      par_evt_o <= '0;
    end else begin
      par_evt_o.corr   <= |(core_ctrl_par_err_i & ~core_ctrl_par_multi_i);
      par_evt_o.uncorr <= |(core_ctrl_par_err_i & core_ctrl_par_multi_i);
      par_evt_o.addr   <= '0;
      if (core_ctrl_par_err_i[0]) begin
        par_evt_o.addr <= 16'(core_ctrl_par_lane_i[0]);
      end else if (core_ctrl_par_err_i[1]) begin
        par_evt_o.addr <= 16'(core_ctrl_par_lane_i[1]);
      end
    end
  end

  // -----------------------------------------------------------------------------------------
  // Core command requests
  // -----------------------------------------------------------------------------------------
  assign sqz_free  = !sqz_cmd_valid_q || sqz_ctrl_cmd_ready_i;
  assign core_free = !core_cmd_valid_q || core_ctrl_cmd_ready_i;

  for (genvar l = 0; l < LANES; l++) begin : gen_req
    always_comb begin
      lane_req[l]           = 1'b0;
      lane_digest[l]        = 1'b0;
      lane_cmd[l]           = '0;
      lane_cmd[l].alg       = alg_q[l];
      lane_cmd[l].lane_mask = lane_mask_of(alg_q[l], l);
      case (ls_q[l])
        LS_ABSORB: begin
          lane_req[l]    = !init_done_q[l] && !kill_q[l];
          lane_cmd[l].op = CORE_INIT;
        end
        LS_OUTPUT: begin
          if (need_permute_q[l]) begin
            lane_req[l]    = !kill_q[l];
            lane_cmd[l].op = CORE_PERMUTE;
          end else begin
            lane_req[l]    = !kill_q[l] && sqz_free && (order_count < ORDER_COUNT_MAX) &&
                (sqz_out_q[l] < SQZ_OUT_MAX);
            lane_digest[l] = 1'b1;
            lane_cmd[l].op = CORE_DIGEST;
          end
        end
        LS_CLEAR: begin
          // The core zeroes only the halves in the mask: a 64-bit or Keccak job owns both,
          // a SHA-224/256 job its own, so the other lane's job is not touched.
          lane_req[l]    = 1'b1;
          lane_cmd[l].op = CORE_CLEAR;
          if (!alg_is_sha256_family(alg_q[l])) begin
            lane_cmd[l].lane_mask = '1;
          end
        end
        default: ;
      endcase
    end

    assign absorbing[l] = (ls_q[l] == LS_ABSORB) && init_done_q[l] && !kill_q[l];
    assign blk_rdy[l]   = absorbing[l] && pad_ctrl_blk_ready_i[l] && !untaken_q[l];
  end

  // Lockstep: all absorbing lanes together, or whatever is ready when the core would idle.
  assign core_idle = !core_ctrl_busy_i && !core_cmd_valid_q && !core_xfer_q;
  assign block_req = (blk_rdy != '0) && ((blk_rdy == absorbing) || core_idle);

  always_comb begin
    block_cmd           = '0;
    block_cmd.op        = CORE_BLOCK;
    block_cmd.lane_mask = blk_rdy;
    block_cmd.alg       = blk_rdy[0] ? alg_q[0] : alg_q[1];
  end

  // Fixed priority: lane 0's own command, lane 1's, then the block.
  always_comb begin
    lane_gnt  = '0;
    block_gnt = 1'b0;
    if (core_free) begin
      if (lane_req[0]) begin
        lane_gnt[0] = 1'b1;
      end else if (lane_req[1]) begin
        lane_gnt[1] = 1'b1;
      end else if (block_req) begin
        block_gnt = 1'b1;
      end
    end
  end

  assign core_load = (lane_gnt != '0) || block_gnt;
  assign core_cmd_next = lane_gnt[0] ? lane_cmd[0] : lane_gnt[1] ? lane_cmd[1] : block_cmd;
  assign sqz_load = |(lane_gnt & lane_digest);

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
      sqz_cmd_q <= sqz_cmd_next;
    end
  end

  assign ctrl_core_cmd_valid_o = core_cmd_valid_q;
  assign ctrl_core_cmd_o       = core_cmd_q;
  assign ctrl_sqz_cmd_valid_o  = sqz_cmd_valid_q;
  assign ctrl_sqz_cmd_o        = sqz_cmd_q;

  // Squeeze command of the granted DIGEST: one chunk of at most one rate block.
  always_comb begin
    logic l;
    l                   = lane_gnt[1];
    sqz_cmd_next        = '0;
    sqz_cmd_next.job_id = job_id_q[l];
    sqz_cmd_next.lane   = l;
    sqz_cmd_next.alg    = alg_q[l];
    sqz_cmd_next.skip   = '0;
    sqz_cmd_next.nbytes = rem_more[l] ? rate_q[l] : out_rem_q[l][7:0];
    sqz_cmd_next.last   = !rem_more[l];
  end

  // Bytes left after a chunk: the compare and the subtraction run side by side.
  for (genvar l = 0; l < LANES; l++) begin : gen_rem
    assign rem_more[l]  = (out_rem_q[l] > LEN_W'(rate_q[l]));
    assign rem_after[l] = rem_more[l] ? (out_rem_q[l] - LEN_W'(rate_q[l])) : '0;
  end

  // -----------------------------------------------------------------------------------------
  // Block order: lane masks of issued CORE_BLOCKs until the core captures each
  // -----------------------------------------------------------------------------------------
  assign blk_fifo_push = block_gnt;

  hce_sync_fifo #(
      .WIDTH(LANES),
      .DEPTH(LANES)
  ) u_blk_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (blk_fifo_push),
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

  always_comb begin
    clear_core_d = clear_core_q;
    if (core_xfer_now) begin
      clear_core_d = clear_reg;
    end else if (core_idle) begin
      clear_core_d = '0;
    end
  end

  assign clear_pend = clear_reg | clear_core_q;

  assign core_xfer_now = core_cmd_valid_q && core_ctrl_cmd_ready_i;

  // A lane's padding waits while a CORE_BLOCK that holds its half is not yet captured, or a
  // CORE_CLEAR still to run would zero it. A 64-bit or Keccak job on lane 0 writes both halves,
  // so it also waits for lane 1's (a killed lane-1 job's last block, or its clear).
  assign wide0 = !alg_is_sha256_family(alg_q[0]);
  assign ctrl_pad_hold_o[0] = untaken_q[0] || clear_pend[0] ||
      (wide0 && (untaken_q[1] || clear_pend[1]));
  assign ctrl_pad_hold_o[1] = untaken_q[1] || clear_pend[1];

  always_comb begin
    untaken_d = untaken_q & ~ctrl_pad_taken_o;
    if (block_gnt) begin
      untaken_d = untaken_d | blk_rdy;
    end
  end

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
  assign ctrl_out_sqz_drop_o = order_valid && (kill_q[order_head] || kill_evt[order_head]);

  // -----------------------------------------------------------------------------------------
  // Lane state transitions
  // -----------------------------------------------------------------------------------------
  for (genvar l = 0; l < LANES; l++) begin : gen_next
    always_comb begin
      ls_d[l]           = ls_q[l];
      init_done_d[l]    = init_done_q[l];
      need_permute_d[l] = need_permute_q[l];
      kill_d[l]         = kill_q[l] || kill_evt[l];
      sqz_out_d[l]      = sqz_out_q[l];
      if (lane_gnt[l] && lane_digest[l]) begin
        sqz_out_d[l] = sqz_out_d[l] + 1'b1;
      end
      if (sqz_done_lane[l]) begin
        sqz_out_d[l] = sqz_out_d[l] - 1'b1;
      end
      case (ls_q[l])
        LS_ABSORB: begin
          if (lane_gnt[l]) begin
            init_done_d[l] = 1'b1;
          end
          if (block_gnt && blk_rdy[l] && pad_ctrl_blk_final_i[l]) begin
            ls_d[l]           = LS_OUTPUT;
            need_permute_d[l] = 1'b0;
          end
        end
        LS_OUTPUT: begin
          if (lane_gnt[l]) begin
            need_permute_d[l] = lane_digest[l] && !sqz_cmd_next.last;
            if (lane_digest[l] && sqz_cmd_next.last) begin
              ls_d[l] = LS_CLEAR;
            end
          end
        end
        LS_CLEAR: begin
          if (lane_gnt[l]) begin
            ls_d[l] = LS_STATUS;
          end
        end
        LS_STATUS: begin
          if (status_gnt[l]) begin
            ls_d[l]   = LS_IDLE;
            kill_d[l] = 1'b0;
          end
        end
        default: begin
          if (lane_accept[l]) begin
            ls_d[l]        = job_supported ? LS_ABSORB : LS_STATUS;
            init_done_d[l] = 1'b0;
            kill_d[l]      = 1'b0;
          end
        end
      endcase
      // A kill skips the rest of the job; the half is cleared if the lane was initialized.
      if (kill_evt[l] && (ls_q[l] != LS_STATUS)) begin
        ls_d[l] = (init_done_q[l] || lane_gnt[l]) ? LS_CLEAR : LS_STATUS;
        if ((ls_q[l] == LS_CLEAR) && lane_gnt[l]) begin
          ls_d[l] = LS_STATUS;
        end
      end
    end

    assign status_req[l] = (ls_q[l] == LS_STATUS) && (sqz_out_q[l] == '0) && seq_ctrl_idle_i[l];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ls_q           <= {LANES{LS_IDLE}};
      init_done_q    <= '0;
      need_permute_q <= '0;
      kill_q         <= '0;
      untaken_q      <= '0;
      sqz_out_q      <= '0;
      clear_core_q   <= '0;
    end else begin
      clear_core_q   <= clear_core_d;
      ls_q           <= ls_d;
      init_done_q    <= init_done_d;
      need_permute_q <= need_permute_d;
      kill_q         <= kill_d;
      untaken_q      <= untaken_d;
      sqz_out_q      <= sqz_out_d;
    end
  end

  // Job fields and the status of each lane.
  for (genvar l = 0; l < LANES; l++) begin : gen_job
    always_ff @(posedge clk_i) begin
      if (lane_accept[l]) begin
        job_id_q[l] <= job_i.job_id;
        alg_q[l] <= job_i.alg;
        rate_q[l] <= alg_block_bytes(job_i.alg);
        out_rem_q[l] <= job_out_len;
        status_q[l] <= job_supported ? ST_OK : ST_UNSUPPORTED;
        detail_q[l] <= '0;
      end else begin
        if (lane_gnt[l] && lane_digest[l]) begin
          out_rem_q[l] <= rem_after[l];
        end
        if (kill_evt[l]) begin
          status_q[l] <= kill_status[l];
          detail_q[l] <= kill_detail[l];
        end
      end
    end
  end

  // -----------------------------------------------------------------------------------------
  // Status word registers, one per lane
  // -----------------------------------------------------------------------------------------
  // Each lane loads its own register, so a STATUS word that waits for another job's burst to
  // close never blocks the STATUS word of that burst's job (which closes it). A lane loads its
  // register when it is free or being taken; the lane leaves its job in the load cycle.
  for (genvar l = 0; l < LANES; l++) begin : gen_status
    assign status_gnt[l] = status_req[l] && (!status_valid_q[l] || out_ctrl_status_ready_i[l]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        status_valid_q[l] <= 1'b0;
      end else if (status_gnt[l]) begin
        status_valid_q[l] <= 1'b1;
      end else if (out_ctrl_status_ready_i[l]) begin
        status_valid_q[l] <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (status_gnt[l]) begin
        status_word_q[l]           <= '0;
        status_word_q[l].kind      <= OUT_STATUS;
        status_word_q[l].job_id    <= job_id_q[l];
        status_word_q[l].burst_end <= 1'b1;
        status_word_q[l].status    <= status_q[l];
        status_word_q[l].detail    <= detail_q[l];
      end
    end
  end

  assign ctrl_out_status_valid_o = status_valid_q;
  assign ctrl_out_status_o       = status_word_q;

endmodule
