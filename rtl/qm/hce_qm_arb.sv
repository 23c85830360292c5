// hce_qm_arb: weighted round-robin launch arbiter of the queue manager, work-conserving.
// Function : each requester has a credit of weight_i accepted grants per round (weight 0 is read
//            as 1). A grant goes round-robin to the next requester that has credit left, one
//            grant per pick, so the grants of a round interleave; every accepted grant costs the
//            granted requester one credit. A round ends as soon as no requester has credit
//            left: a queue without a request (no eligible descriptor or no CQ slot) never holds
//            a round open, and the pick that ends the round is made among all requesters and
//            starts the next one, in which every credit is reloaded from its weight (unused
//            credit is dropped, never carried). So a grant is made in every cycle with a
//            request, and every requester that requests throughout gets exactly its weight per
//            round.
// Latency  : combinational from req_i to gnt_o / gnt_idx_o (credit flags and the priority mask
//            are flops); credits move at the edge of an accepted grant.
// Handshake: accept_i is high in a cycle in which the grant was used; unused grants cost nothing.
//            weight_i is read at each round start. gnt_idx_o is 0 when nothing is granted.
module hce_qm_arb #(
    parameter  int unsigned N        = 8,
    parameter  int unsigned WEIGHT_W = 8,
    localparam int unsigned IDX_W    = (N > 1) ? $clog2(N) : 1
) (
    input  logic                           clk_i,     // clock
    input  logic                           rst_ni,    // asynchronous reset, active low
    input  logic [    N-1:0]               req_i,     // requests
    input  logic [    N-1:0][WEIGHT_W-1:0] weight_i,  // grants per round (0 = 1)
    input  logic                           accept_i,  // the grant of this cycle is used
    output logic [    N-1:0]               gnt_o,     // grant, one-hot or zero
    output logic [IDX_W-1:0]               gnt_idx_o  // index of the granted requester
);

  if (N < 2) begin : gen_err_n
    $error("hce_qm_arb: N must be at least 2");
  end
  if (WEIGHT_W < 1) begin : gen_err_weight_w
    $error("hce_qm_arb: WEIGHT_W must be at least 1");
  end

  logic [N-1:0]               prio_mask_q;  // requesters after the last granted one
  logic [N-1:0]               prio_mask_d;
  logic [N-1:0][WEIGHT_W-1:0] credit_q;  // grants left in this round
  logic [N-1:0][WEIGHT_W-1:0] credit_d;
  logic [N-1:0][WEIGHT_W-1:0] credit_base;
  logic [N-1:0]               has_credit_q;  // credit_q != 0, kept as a flop for the grant path
  logic [N-1:0]               has_credit_d;
  logic [N-1:0][WEIGHT_W-1:0] weight_eff;  // weight, 0 read as 1
  logic [N-1:0]               req_credit;
  logic                       round_start;
  logic [N-1:0]               cand;
  logic [N-1:0]               cand_masked;
  logic [N-1:0]               pick_masked;
  logic [N-1:0]               pick_unmasked;
  logic                       gnt_fire;

  // ---------------------------------------------------------------------------------------------
  // Pick: round-robin among requesters with credit, or among all requesters at a round start
  // ---------------------------------------------------------------------------------------------
  assign req_credit  = req_i & has_credit_q;
  assign round_start = ~|req_credit;
  assign cand        = round_start ? req_i : req_credit;

  always_comb begin
    cand_masked   = cand & prio_mask_q;
    pick_masked   = cand_masked & (~cand_masked + 1'b1);
    pick_unmasked = cand & (~cand + 1'b1);
    gnt_o         = (|cand_masked) ? pick_masked : pick_unmasked;
  end

  always_comb begin
    gnt_idx_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      gnt_idx_o |= gnt_o[i] ? IDX_W'(i) : '0;
    end
  end

  assign gnt_fire = accept_i & (|gnt_o);

  // ---------------------------------------------------------------------------------------------
  // Credits and priority: a round start reloads every credit; a grant costs one
  // ---------------------------------------------------------------------------------------------
  // Credit of each requester before this cycle's grant; the weight is a quasi-static register.
  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      weight_eff[i]  = (weight_i[i] == '0) ? WEIGHT_W'(1) : weight_i[i];
      credit_base[i] = round_start ? weight_eff[i] : credit_q[i];
    end
  end

  // A round starts only at an accepted grant: a cycle without one leaves the credits, so an
  // unused grant costs nothing. The granted requester always has credit_base >= 1.
  always_comb begin
    prio_mask_d  = prio_mask_q;
    credit_d     = credit_q;
    has_credit_d = has_credit_q;
    if (gnt_fire) begin
      prio_mask_d = ~(gnt_o | (gnt_o - 1'b1));
      for (int unsigned i = 0; i < N; i++) begin
        if (gnt_o[i]) begin
          credit_d[i]     = credit_base[i] - 1'b1;
          has_credit_d[i] = (credit_base[i] != WEIGHT_W'(1));
        end else if (round_start) begin
          credit_d[i]     = credit_base[i];
          has_credit_d[i] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prio_mask_q  <= '0;
      credit_q     <= '0;
      has_credit_q <= '0;
    end else begin
      prio_mask_q  <= prio_mask_d;
      credit_q     <= credit_d;
      has_credit_q <= has_credit_d;
    end
  end

endmodule
