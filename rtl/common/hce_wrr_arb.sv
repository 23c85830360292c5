// hce_wrr_arb: weighted round-robin arbiter with a combinational grant.
// Function : a requester that wins the round-robin pick keeps the grant for up to weight_i of
//            its accepted grants (weight 0 is read as 1); then the priority moves past it. A
//            holder that drops its request loses the rest of its turn and the pick moves on.
// Latency  : combinational from req_i to gnt_o / gnt_idx_o; hold and priority update at the
//            clock edge.
// Handshake: accept_i is high in a cycle in which the current grant was used; unused grants
//            cost nothing. weight_i may change at any time; it is read at each accepted grant.
//            gnt_idx_o is IDX_W = max(1, $clog2(N)) bits and is 0 when nothing is granted.
module hce_wrr_arb #(
    parameter int unsigned N = 4,
    parameter int unsigned WEIGHT_W = 8,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic                           clk_i,     // clock
    input  logic                           rst_ni,    // asynchronous reset, active low
    input  logic [    N-1:0]               req_i,     // requests
    input  logic [    N-1:0][WEIGHT_W-1:0] weight_i,  // accepted grants per turn (0 = 1)
    input  logic                           accept_i,  // the grant of this cycle is used
    output logic [    N-1:0]               gnt_o,     // grant, one-hot or zero
    output logic [IDX_W-1:0]               gnt_idx_o  // index of the granted requester
);

  if (N < 1) begin : gen_err_n
    $error("hce_wrr_arb: N must be at least 1");
  end
  if (WEIGHT_W < 1) begin : gen_err_weight_w
    $error("hce_wrr_arb: WEIGHT_W must be at least 1");
  end

  logic [       N-1:0] prio_mask_q;  // requesters after the last turn's owner
  logic [       N-1:0] prio_mask_d;
  logic                hold_q;  // a turn is in progress
  logic                hold_d;
  logic [       N-1:0] hold_oh_q;  // owner of the turn in progress
  logic [       N-1:0] hold_oh_d;
  logic [WEIGHT_W-1:0] hold_cnt_q;  // accepted grants of the turn so far
  logic [WEIGHT_W-1:0] hold_cnt_d;
  logic                hold_active;
  logic [       N-1:0] req_masked;
  logic [       N-1:0] pick_masked;
  logic [       N-1:0] pick_unmasked;
  logic [       N-1:0] pick;
  logic [WEIGHT_W-1:0] gnt_weight;
  logic                turn_last;
  logic                gnt_fire;

  // The turn continues while its owner requests.
  assign hold_active = hold_q & (|(req_i & hold_oh_q));

  // Round-robin pick among requesters after the last turn's owner.
  always_comb begin
    req_masked    = req_i & prio_mask_q;
    pick_masked   = req_masked & (~req_masked + 1'b1);
    pick_unmasked = req_i & (~req_i + 1'b1);
    pick          = (|req_masked) ? pick_masked : pick_unmasked;
  end

  assign gnt_o = hold_active ? hold_oh_q : pick;
  assign gnt_fire = accept_i & (|gnt_o);

  always_comb begin
    gnt_idx_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      gnt_idx_o |= gnt_o[i] ? IDX_W'(i) : '0;
    end
  end

  // The accepted grant that ends the turn: the count reaches the weight (0 read as 1).
  always_comb begin
    gnt_weight = weight_i[gnt_idx_o];
    if (hold_active) begin
      turn_last = (hold_cnt_q + 1'b1 >= gnt_weight);
    end else begin
      turn_last = (gnt_weight <= WEIGHT_W'(1));
    end
  end

  // Turn state: a new turn starts at an accepted pick; the priority moves past its owner at
  // once so that the next pick, when the turn ends or is dropped, starts after it.
  always_comb begin
    prio_mask_d = prio_mask_q;
    hold_d      = hold_active;
    hold_oh_d   = hold_oh_q;
    hold_cnt_d  = hold_cnt_q;
    if (gnt_fire) begin
      if (!hold_active) begin
        prio_mask_d = ~(gnt_o | (gnt_o - 1'b1));
        hold_oh_d   = gnt_o;
        hold_cnt_d  = WEIGHT_W'(1);
      end else begin
        hold_cnt_d = hold_cnt_q + 1'b1;
      end
      hold_d = ~turn_last;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prio_mask_q <= '0;
      hold_q      <= 1'b0;
      hold_oh_q   <= '0;
      hold_cnt_q  <= '0;
    end else begin
      prio_mask_q <= prio_mask_d;
      hold_q      <= hold_d;
      hold_oh_q   <= hold_oh_d;
      hold_cnt_q  <= hold_cnt_d;
    end
  end

endmodule
