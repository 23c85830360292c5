// hce_vfy_fork_chk: bound checker of the one-read-stream pairing of verified jobs (hce_vfy_fork).
// Function : the copy is taken at least VFY_LAG eclk after its primary; a beat of a live pair
//            leaves the primary's read-data FIFO only in a cycle in which the primary's lane and
//            the copy's follower buffer both take it; each popped beat is taken once by each
//            side (a lane take pops exactly one entry, a follower buffer never overflows); a copy
//            forwards no read command and receives no beat on its own stream; poisoned stand-in
//            beats only after the primary has ended; the lane ports keep the handshake rule.
// Latency  : properties sampled at the rising edge of clk_i; disabled in reset.
// Handshake: observes only.
module hce_vfy_fork_chk
  import hce_pkg::*;
  import hce_disp_pkg::*;
#(
    parameter  int unsigned NUM_CORES  = 4,
    parameter  int unsigned AXI_DATA_W = 128,
    localparam int unsigned NumStreams = 2 * NUM_CORES
) (
    input logic                                           clk_i,
    input logic                                           rst_ni,
    input logic          [NumStreams-1:0]                 take_i,        // a job taken on s
    input hce_core_job_t                                  job_i,         // the offered job
    input logic          [NumStreams-1:0]                 live_i,        // pair of lead s is live
    input logic          [NumStreams-1:0][  STREAM_W-1:0] peer_i,        // lead s: its copy
    input logic          [NumStreams-1:0]                 fol_i,         // s runs (ran) a copy
    input logic          [NumStreams-1:0]                 busy_i,        // lane has a job
    input logic          [NumStreams-1:0]                 x_valid_i,     // read-data FIFO head
    input logic          [NumStreams-1:0]                 x_ready_i,     // read-data FIFO pop
    input logic          [NumStreams-1:0]                 cl_valid_i,    // lane offer
    input logic          [NumStreams-1:0]                 cl_ready_i,    // lane ready
    input hce_rd_meta_t  [NumStreams-1:0]                 cl_meta_i,
    input logic          [NumStreams-1:0][AXI_DATA_W-1:0] cl_data_i,
    input logic          [NumStreams-1:0]                 buf_push_i,    // follower buffer write
    input logic          [NumStreams-1:0]                 buf_pop_i,     // follower buffer read
    input logic          [NumStreams-1:0][           1:0] buf_cnt_i,     // follower buffer entries
    input logic          [NumStreams-1:0]                 stub_offer_i,  // poisoned stand-in beat
    input logic          [NumStreams-1:0]                 pdone_i,       // its primary has ended
    input logic          [NumStreams-1:0][           3:0] fcmd_i,        // outstanding copy cmds
    input logic          [ NUM_CORES-1:0]                 arb_valid_i,   // command forwarded
    input hce_rd_cmd_t   [ NUM_CORES-1:0]                 cmd_i
);

  // Set-only flag of the checker: no property before the bench's first reset.
  logic armed_q;
  initial armed_q = 1'b0;
  // verilator lint_off LATCH
  always @(rst_ni) if (!rst_ni) armed_q = 1'b1;
  // verilator lint_on LATCH

  localparam int unsigned AgeW = 4;

  // Cycles since the last PRIMARY take of each stream (saturating): 1 in the cycle after it.
  logic [NumStreams-1:0][AgeW-1:0] age_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '1;
    end else begin
      for (int s = 0; s < NumStreams; s++) begin
        if (take_i[s] && (job_i.vfy_role == VFY_ROLE_PRIMARY)) begin
          age_q[s] <= AgeW'(1);
        end else if (age_q[s] != '1) begin
          age_q[s] <= age_q[s] + 1'b1;
        end
      end
    end
  end

  logic unused_job;
  assign unused_job = ^job_i;

  for (genvar s = 0; s < NumStreams; s++) begin : gen_s
    logic [AgeW-1:0] prm_age;
    assign prm_age = age_q[job_i.vfy_peer];

    a_copy_lag :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q)
        take_i[s] && (job_i.vfy_role == VFY_ROLE_COPY) |-> (prm_age >= AgeW'(VFY_LAG)))
    else
      $error("hce_vfy_fork_chk: copy on stream %0d taken %0d eclk after its primary", s, prm_age);

    // A beat of a live pair leaves the FIFO only when both sides take it in that cycle.
    a_release_both :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q)
        x_valid_i[s] && x_ready_i[s] && live_i[s] |-> buf_push_i[peer_i[s]] &&
        cl_valid_i[s] && cl_ready_i[s])
    else $error("hce_vfy_fork_chk: beat of stream %0d released without its copy's buffer", s);

    // A lane that does not run a copy takes exactly the beat it pops (no beat twice, none lost).
    a_take_pops :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q)
        !fol_i[s] |-> ((cl_valid_i[s] && cl_ready_i[s]) == (x_valid_i[s] && x_ready_i[s])))
    else $error("hce_vfy_fork_chk: lane %0d take and FIFO pop differ", s);

    // A copy's take of a buffered beat frees that entry in the same cycle (offered once).
    a_fol_take_pops :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q)
        fol_i[s] && cl_valid_i[s] && cl_ready_i[s] && (buf_cnt_i[s] != 2'd0) |-> buf_pop_i[s])
    else $error("hce_vfy_fork_chk: copy lane %0d took a beat its buffer kept", s);

    a_buf_no_overflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q)
        buf_push_i[s] |-> (buf_cnt_i[s] != 2'd2))
    else $error("hce_vfy_fork_chk: follower buffer %0d written while full", s);

    a_buf_no_underflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q)
        buf_pop_i[s] |-> (buf_cnt_i[s] != 2'd0))
    else $error("hce_vfy_fork_chk: follower buffer %0d read while empty", s);

    // A running copy issues no read of its own, so its own read-data FIFO stays empty.
    a_copy_own_empty :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q)
        fol_i[s] && busy_i[s] |-> !x_valid_i[s])
    else $error("hce_vfy_fork_chk: beat on the own stream %0d of a running copy", s);

    a_stub_after_primary :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q)
        stub_offer_i[s] |-> pdone_i[s] && (buf_cnt_i[s] == 2'd0))
    else $error("hce_vfy_fork_chk: stand-in beat on stream %0d while its primary runs", s);

    a_fcmd_no_wrap :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q)
        fol_i[s] && (fcmd_i[s] == 4'hF) |=> (fcmd_i[s] != 4'h0) || $past(
        take_i[s]
    ))
    else $error("hce_vfy_fork_chk: outstanding copy command count of stream %0d wrapped", s);

    c_stub :
    cover property (@(posedge clk_i) disable iff (!rst_ni || !armed_q) stub_offer_i[s]);

    hce_hs_chk #(
        .WIDTH($bits(hce_rd_meta_t) + AXI_DATA_W)
    ) u_lane_hs (
        .clk_i  (clk_i),
        .rst_ni (rst_ni && armed_q),
        .valid_i(cl_valid_i[s]),
        .ready_i(cl_ready_i[s]),
        .data_i ({cl_meta_i[s], cl_data_i[s]})
    );
  end

  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_c
    a_copy_cmd_dropped :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q)
        arb_valid_i[c] |-> !fol_i[cmd_i[c].stream])
    else $error("hce_vfy_fork_chk: a copy's read command forwarded (core %0d)", c);
  end

endmodule
