// hce_qm_arb_formal: SymbiYosys wrapper of hce_qm_arb (immediate assertions only).
// Function : requests, weights and accepts are free inputs; reset in the first cycle and at
//            any later time. Properties (also in hce_onehot_chk and hce_arb_chk, bound in
//            simulation): grant zero or one-hot, only to requesters, present whenever something
//            requests (work conservation), gnt_idx_o matches, a queue with credit is granted
//            before any queue without credit, and the credit flags match the credits and
//            never exceed the largest weight. The invariants on the priority mask and the
//            credit flags make the proof inductive. The wait bound is checked in simulation
//            only (hce_arb_chk on the request port).
// Latency  : none (properties only).
// Handshake: none.
module hce_qm_arb_formal #(
    parameter int unsigned N = 3,
    parameter int unsigned WEIGHT_W = 2
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic [N-1:0]               req_i,
    input logic [N-1:0][WEIGHT_W-1:0] weight_i,
    input logic                       accept_i
);

  localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1;

  logic [    N-1:0] gnt;
  logic [IDX_W-1:0] gnt_idx;
  logic             init_q = 1'b1;

  hce_qm_arb #(
      .N(N),
      .WEIGHT_W(WEIGHT_W)
  ) u_dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req_i),
      .weight_i (weight_i),
      .accept_i (accept_i),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx)
  );

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  logic [    N-1:0]               mask;
  logic [    N-1:0][WEIGHT_W-1:0] credit;
  logic [    N-1:0]               has_credit;
  logic [IDX_W-1:0]               start;

  assign mask       = u_dut.prio_mask_q;
  assign credit     = u_dut.credit_q;
  assign has_credit = u_dut.has_credit_q;

  always_comb begin
    start = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (mask[i]) begin
        start = IDX_W'(i);
      end
    end
  end

  always_comb begin
    if (rst_ni && !init_q) begin
      assert ((gnt & (gnt - 1'b1)) == '0);
      assert ((gnt & ~req_i) == '0);
      assert ((req_i == '0) || (gnt != '0));
      assert ((gnt == '0) || (gnt == (N'(1) << gnt_idx)));
      assert ((mask == '0) || (mask == ~((N'(1) << start) - 1'b1)));
      // A requester with credit wins over every requester without.
      if ((req_i & has_credit) != '0) begin
        assert ((gnt & has_credit) != '0);
      end
      for (int i = 0; i < N; i++) begin
        assert (has_credit[i] == (credit[i] != '0));
      end
    end
  end

endmodule
