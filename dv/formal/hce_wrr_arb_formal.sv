// hce_wrr_arb_formal: SymbiYosys wrapper of hce_wrr_arb (immediate assertions only).
// Function : requests, weights and accepts are free inputs; reset in the first cycle and at
//            any later time. Properties (also in hce_onehot_chk and hce_arb_chk, bound in
//            simulation): grant zero or one-hot, only to requesters, present whenever something
//            requests, gnt_idx_o matches, and a requester that keeps requesting waits for at
//            most (N - 1) * (2^WEIGHT_W - 1) accepted grants to others. The invariants on the
//            turn state and the priority mask make the proof inductive.
// Latency  : none (properties only).
// Handshake: none.
module hce_wrr_arb_formal #(
    parameter int unsigned N = 4,
    parameter int unsigned WEIGHT_W = 2
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic [N-1:0]               req_i,
    input logic [N-1:0][WEIGHT_W-1:0] weight_i,
    input logic                       accept_i
);

  localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned W_MAX = (1 << WEIGHT_W) - 1;
  localparam int unsigned MAX_WAIT = (N - 1) * W_MAX;
  localparam int unsigned WAIT_W = $clog2(MAX_WAIT + 2);

  logic [    N-1:0] gnt;
  logic [IDX_W-1:0] gnt_idx;
  logic             init_q = 1'b1;

  hce_wrr_arb #(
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

  logic [       N-1:0] mask;
  logic                hold;
  logic [       N-1:0] hold_oh;
  logic [WEIGHT_W-1:0] hold_cnt;
  logic [   IDX_W-1:0] start;

  assign mask = u_dut.prio_mask_q;
  assign hold = u_dut.hold_q;
  assign hold_oh = u_dut.hold_oh_q;
  assign hold_cnt = u_dut.hold_cnt_q;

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
      // A turn in progress has one owner, just before the search start, and fewer accepted
      // grants than the largest weight.
      if (hold) begin
        assert (hold_oh != '0 && (hold_oh & (hold_oh - 1'b1)) == '0);
        assert (mask == ~(hold_oh | (hold_oh - 1'b1)));
        assert (hold_cnt != '0 && 32'(hold_cnt) < W_MAX);
      end
    end
  end

  for (genvar i = 0; i < N; i++) begin : gen_wait
    logic [WAIT_W-1:0] wait_q;
    int unsigned distance;  // cyclic distance from the search start to requester i

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q <= '0;
      end else if (!req_i[i] || gnt[i]) begin
        wait_q <= '0;
      end else if (accept_i && (gnt != '0)) begin
        wait_q <= wait_q + 1'b1;
      end
    end

    assign distance = (i >= int'(start)) ? i - int'(start) : i + N - int'(start);

    always_comb begin
      if (rst_ni && !init_q) begin
        assert (32'(wait_q) <= MAX_WAIT);
        if (hold && hold_oh[i]) begin
          assert (wait_q == '0);
        end
        if (hold && !hold_oh[i]) begin
          assert (32'(wait_q) + W_MAX * distance <= W_MAX * (N - 2) + 32'(hold_cnt));
        end
        if (!hold) begin
          assert (32'(wait_q) + W_MAX * distance <= W_MAX * (N - 1));
        end
      end
    end
  end

endmodule
