// hce_vfy_fork: one read stream for both runs of a verified job (eclk, build option VERIFY).
// Function : sits between the read-data FIFOs of the crossing and the clusters, and between the
//            clusters' read commands and the read-command arbiter. A PRIMARY take on stream p
//            opens the pair p -> f (f = the job's vfy_peer); the copy's commands on f are taken
//            and dropped, and each beat of p that p's lane takes is written in the same cycle
//            into f's 2-entry follower buffer, from which f's lane takes it. The read-data FIFO
//            of p is popped only then, so a beat is released once both runs have taken it. The
//            pair stays live until the copy, once started, is no longer busy; leftover buffer
//            entries are then dropped. A copy with commands its ended primary never issued gets
//            one poisoned last beat per command. Streams of unverified jobs pass unchanged.
// Latency  : none on the primary's path (the FIFO head is offered in its own cycle); the copy
//            sees a beat at the earliest one cycle after the primary's lane took it.
// Handshake: valid/ready on every command and beat port; an offer never falls before it is
//            taken (every gate of a valid is a flop that only its own transfer can clear).
module hce_vfy_fork
  import hce_pkg::*;
#(
    parameter  int unsigned NUM_CORES  = 4,
    parameter  int unsigned AXI_DATA_W = 128,
    localparam int unsigned NumStreams = 2 * NUM_CORES
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // Core-job takes of the dispatcher's offer (observed) and the clusters' lane state
    input  logic          [ NUM_CORES-1:0]                 job_valid_i,
    input  logic          [ NUM_CORES-1:0]                 job_ready_i,
    input  hce_core_job_t                                  job_i,
    input  logic          [ NUM_CORES-1:0][     LANES-1:0] lane_busy_i,
    // Read commands: clusters -> fork -> read-command arbiter
    input  logic          [ NUM_CORES-1:0]                 cl_cmd_valid_i,
    output logic          [ NUM_CORES-1:0]                 cl_cmd_ready_o,
    input  hce_rd_cmd_t   [ NUM_CORES-1:0]                 cl_cmd_i,
    output logic          [ NUM_CORES-1:0]                 arb_cmd_valid_o,
    input  logic          [ NUM_CORES-1:0]                 arb_cmd_ready_i,
    output hce_rd_cmd_t   [ NUM_CORES-1:0]                 arb_cmd_o,
    // Read data from the read-data FIFOs of the crossing, one per stream
    input  logic          [NumStreams-1:0]                 x_rd_valid_i,
    output logic          [NumStreams-1:0]                 x_rd_ready_o,
    input  hce_rd_meta_t  [NumStreams-1:0]                 x_rd_meta_i,
    input  logic          [NumStreams-1:0][AXI_DATA_W-1:0] x_rd_data_i,
    // Read data to the clusters' lanes, one per stream
    output logic          [NumStreams-1:0]                 cl_rd_valid_o,
    input  logic          [NumStreams-1:0]                 cl_rd_ready_i,
    output hce_rd_meta_t  [NumStreams-1:0]                 cl_rd_meta_o,
    output logic          [NumStreams-1:0][AXI_DATA_W-1:0] cl_rd_data_o
);

  if (NUM_CORES < 2 || NUM_CORES > MAX_CORES) begin : gen_err_cores
    $error("hce_vfy_fork: NUM_CORES must be 2..MAX_CORES (a copy runs on another core)");
  end
  if (AXI_DATA_W != 64 && AXI_DATA_W != 128) begin : gen_err_width
    $error("hce_vfy_fork: AXI_DATA_W must be 64 or 128");
  end

  localparam int unsigned FcmdW = 4;  // outstanding copy commands, as the sequencer counts them

  typedef struct packed {
    hce_rd_meta_t          meta;
    logic [AXI_DATA_W-1:0] data;
  } fork_beat_t;

  // Only the role, the peer stream and the lane of an offered job are read here.
  logic unused_job;
  assign unused_job = ^job_i;

  // ---------------------------------------------------------------------------------------------
  // Takes: stream s = 2 * core + lane of the offered job
  // ---------------------------------------------------------------------------------------------
  logic [NumStreams-1:0] take;
  logic [NumStreams-1:0] busy;

  for (genvar s = 0; s < NumStreams; s++) begin : gen_take
    assign take[s] = job_valid_i[s/2] && job_ready_i[s/2] && (job_i.lane == LANE_ID_W'(s % 2));
    assign busy[s] = lane_busy_i[s/2][s%2];
  end

  // Pair state. peer_q: the job's vfy_peer (a primary's copy stream, a copy's primary stream).
  // Lead side (stream p): lead_q, cst_q (copy taken). Follower side (stream f): fol_q (runs or
  // ran a copy), fcmd_q.
  logic [NumStreams-1:0]               lead_q;
  logic [NumStreams-1:0][STREAM_W-1:0] peer_q;
  logic [NumStreams-1:0]               cst_q;
  logic [NumStreams-1:0]               cst_d;
  logic [NumStreams-1:0]               fol_q;
  logic [NumStreams-1:0][   FcmdW-1:0] fcmd_q;
  logic [NumStreams-1:0][   FcmdW-1:0] fcmd_d;

  // A copy take on f names its primary p: the pair p -> f is marked started.
  always_comb begin
    cst_d = cst_q;
    for (int p = 0; p < NumStreams; p++) begin
      for (int f = 0; f < NumStreams; f++) begin
        if (take[f] && (job_i.vfy_role == VFY_ROLE_COPY) && (job_i.vfy_peer == STREAM_W'(p)) &&
            lead_q[p] && (peer_q[p] == STREAM_W'(f))) begin
          cst_d[p] = 1'b1;
        end
      end
      if (take[p]) begin
        cst_d[p] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_q <= '0;
      cst_q  <= '0;
      fol_q  <= '0;
      fcmd_q <= '0;
    end else begin
      cst_q  <= cst_d;
      fcmd_q <= fcmd_d;
      for (int s = 0; s < NumStreams; s++) begin
        if (take[s]) begin
          lead_q[s] <= (job_i.vfy_role == VFY_ROLE_PRIMARY);
          fol_q[s]  <= (job_i.vfy_role == VFY_ROLE_COPY);
        end
      end
    end
  end

  // Datapath registers of the pair: loaded with the take, read only while lead_q / fol_q.
  always_ff @(posedge clk_i) begin
    for (int s = 0; s < NumStreams; s++) begin
      if (take[s]) begin
        peer_q[s] <= job_i.vfy_peer;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Live pairs: from the primary's take until the started copy is no longer busy
  // ---------------------------------------------------------------------------------------------
  logic [NumStreams-1:0] live;  // lead side: the pair's beats also go to the follower buffer
  logic [NumStreams-1:0] owned;  // follower side: a live pair feeds this buffer
  logic [NumStreams-1:0] pdone;  // follower side: its primary has ended and has nothing left

  for (genvar p = 0; p < NumStreams; p++) begin : gen_live
    logic [STREAM_W-1:0] f;
    assign f = peer_q[p];
    assign live[p] = lead_q[p] &&
        (!cst_q[p] || (fol_q[f] && (peer_q[f] == STREAM_W'(p)) && busy[f]));
  end

  always_comb begin
    owned = '0;
    for (int p = 0; p < NumStreams; p++) begin
      if (live[p]) begin
        owned[peer_q[p]] = 1'b1;
      end
    end
  end

  for (genvar f = 0; f < NumStreams; f++) begin : gen_pdone
    logic [STREAM_W-1:0] p;
    assign p = peer_q[f];
    assign pdone[f] = lead_q[p] && (peer_q[p] == STREAM_W'(f)) && cst_q[p] && !busy[p] &&
        !x_rd_valid_i[p];
  end

  // ---------------------------------------------------------------------------------------------
  // Follower buffers (2 entries per stream, flops)
  // ---------------------------------------------------------------------------------------------
  logic       [NumStreams-1:0]      buf_push;
  fork_beat_t [NumStreams-1:0]      buf_in;
  logic       [NumStreams-1:0]      buf_pop;
  logic       [NumStreams-1:0][1:0] buf_cnt;
  logic       [NumStreams-1:0]      buf_full_n;
  logic       [NumStreams-1:0]      buf_valid;
  fork_beat_t [NumStreams-1:0]      buf_head;
  logic       [NumStreams-1:0]      buf_room;  // lead side: the pair's follower buffer has room
  logic       [NumStreams-1:0]      x_take;

  // A primary beat is pushed into its follower's buffer in the cycle its lane takes it.
  always_comb begin
    buf_push = '0;
    buf_in   = '0;
    for (int p = 0; p < NumStreams; p++) begin
      if (x_take[p] && live[p]) begin
        buf_push[peer_q[p]] = 1'b1;
        buf_in[peer_q[p]]   = fork_beat_t'({x_rd_meta_i[p], x_rd_data_i[p]});
      end
    end
  end

  // The follower buffers: 2-entry first-word-fall-through FIFOs (a beat written is offered to
  // the copy's lane in the next cycle; not-full and not-empty come from flops).
  for (genvar s = 0; s < NumStreams; s++) begin : gen_buf
    assign buf_room[s] = buf_full_n[peer_q[s]];

    hce_sync_fifo #(
        .WIDTH($bits(fork_beat_t)),
        .DEPTH(2)
    ) u_buf (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (buf_push[s]),
        .in_ready_o (buf_full_n[s]),
        .in_data_i  (buf_in[s]),
        .out_valid_o(buf_valid[s]),
        .out_ready_i(buf_pop[s]),
        .out_data_o (buf_head[s]),
        .count_o    (buf_cnt[s])
    );
  end

  // The buffer counts are read by the bound checker only.
  logic unused_buf_cnt;
  assign unused_buf_cnt = ^buf_cnt;

  logic       [NumStreams-1:0] buf_offer;
  logic       [NumStreams-1:0] stub_offer;  // poisoned last beat for a command never issued
  logic       [NumStreams-1:0] f_take;
  fork_beat_t                  stub_beat;

  always_comb begin
    stub_beat             = '0;
    stub_beat.meta.nbytes = 5'd1;
    stub_beat.meta.last   = 1'b1;
    stub_beat.meta.poison = 1'b1;
  end

  for (genvar s = 0; s < NumStreams; s++) begin : gen_lane
    // A follower lane takes from its buffer while it has a command outstanding; the primary's
    // lane (and every unpaired lane) takes from its own read-data FIFO, the primary only while
    // its follower's buffer has room.
    assign buf_offer[s]  = fol_q[s] && (fcmd_q[s] != '0) && buf_valid[s] && owned[s];
    assign stub_offer[s] = fol_q[s] && (fcmd_q[s] != '0) && !buf_valid[s] && pdone[s];

    always_comb begin
      if (fol_q[s]) begin
        cl_rd_valid_o[s] = buf_offer[s] || stub_offer[s];
        {cl_rd_meta_o[s], cl_rd_data_o[s]} = buf_valid[s] ? buf_head[s] : stub_beat;
        x_rd_ready_o[s] = 1'b0;
      end else begin
        cl_rd_valid_o[s] = x_rd_valid_i[s] && (!live[s] || buf_room[s]);
        cl_rd_meta_o[s]  = x_rd_meta_i[s];
        cl_rd_data_o[s]  = x_rd_data_i[s];
        x_rd_ready_o[s]  = cl_rd_ready_i[s] && (!live[s] || buf_room[s]);
      end
    end

    assign x_take[s]  = x_rd_valid_i[s] && x_rd_ready_o[s];
    assign f_take[s]  = fol_q[s] && cl_rd_valid_o[s] && cl_rd_ready_i[s];
    // Leftover entries of an ended pair are dropped one per cycle.
    assign buf_pop[s] = (f_take[s] && buf_valid[s]) || (!owned[s] && buf_valid[s]);
  end

  // ---------------------------------------------------------------------------------------------
  // Commands: a copy's commands are taken and counted, never forwarded
  // ---------------------------------------------------------------------------------------------
  logic [NUM_CORES-1:0] drop;

  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_cmd
    assign drop[c]            = fol_q[cl_cmd_i[c].stream];
    assign arb_cmd_valid_o[c] = cl_cmd_valid_i[c] && !drop[c];
    assign arb_cmd_o[c]       = cl_cmd_i[c];
    assign cl_cmd_ready_o[c]  = drop[c] || arb_cmd_ready_i[c];
  end

  always_comb begin
    fcmd_d = fcmd_q;
    for (int s = 0; s < NumStreams; s++) begin
      if (f_take[s] && cl_rd_meta_o[s].last) begin
        fcmd_d[s] = fcmd_d[s] - 1'b1;
      end
      for (int c = 0; c < NUM_CORES; c++) begin
        if (cl_cmd_valid_i[c] && drop[c] && (cl_cmd_i[c].stream == STREAM_W'(s))) begin
          fcmd_d[s] = fcmd_d[s] + 1'b1;
        end
      end
      if (take[s]) begin
        fcmd_d[s] = '0;
      end
    end
  end

endmodule
