// hce_cov_wrr_chk: test-plan cover point Q_WRR_SHARE at the queue manager's weighted arbiter
// (cover property, bound into hce_qm_arb; make coverage reads its count, --coverage-user).
// Function : counts the accepted grants of each requester within the current round; the point
//            is hit when a round ends (the pick that starts the next round) with two or more
//            requesters still requesting, every one of them granted exactly its weight in the
//            round that ended, and two of them of different weights.
// Latency  : sampled at the rising edge of clk_i (aclk); disabled in reset.
// Handshake: observes only.
module hce_cov_wrr_chk #(
    parameter  int unsigned N        = 8,
    parameter  int unsigned WEIGHT_W = 8,
    localparam int unsigned IDX_W    = (N > 1) ? $clog2(N) : 1
) (
    input logic                           clk_i,          // clock
    input logic                           rst_ni,         // reset, active low
    input logic [    N-1:0]               req_i,          // requests
    input logic [    N-1:0][WEIGHT_W-1:0] weight_eff_i,   // grants per round (0 read as 1)
    input logic                           round_start_i,  // this pick starts a round
    input logic                           gnt_fire_i,     // a grant is accepted
    input logic [IDX_W-1:0]               gnt_idx_i       // its requester
);

  logic        [N-1:0][WEIGHT_W:0] cnt_q;  // accepted grants of each requester in this round
  logic                            exact;  // every requester got exactly its weight
  logic                            mixed;  // two requesters of different weights
  int unsigned                     nreq;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_q <= '0;
    end else if (gnt_fire_i) begin
      for (int unsigned q = 0; q < N; q++) begin
        if (round_start_i) begin
          cnt_q[q] <= (IDX_W'(q) == gnt_idx_i) ? (WEIGHT_W + 1)'(1) : '0;
        end else if (IDX_W'(q) == gnt_idx_i) begin
          cnt_q[q] <= cnt_q[q] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    exact = 1'b1;
    mixed = 1'b0;
    nreq  = 0;
    for (int unsigned q = 0; q < N; q++) begin
      if (req_i[q]) begin
        nreq  = nreq + 1;
        exact = exact && (cnt_q[q] == {1'b0, weight_eff_i[q]});
        for (int unsigned p = 0; p < N; p++) begin
          mixed = mixed || (req_i[p] && weight_eff_i[p] != weight_eff_i[q]);
        end
      end
    end
  end

  Q_WRR_SHARE :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      gnt_fire_i && round_start_i && exact && mixed && nreq >= 2);

endmodule
