// hce_rr_arb_formal: SymbiYosys wrapper of hce_rr_arb (immediate assertions only).
// Function : requests and accepts are free inputs; reset is applied in the first cycle and
//            may be applied again at any time. Properties (also in hce_onehot_chk and
//            hce_arb_chk, bound in simulation): grant zero or one-hot, only to requesters,
//            present whenever something requests, gnt_idx_o matches, and a requester that keeps
//            requesting waits for at most N - 1 accepted grants to others. The invariants on
//            the priority mask make the proof inductive.
// Latency  : none (properties only).
// Handshake: none.
module hce_rr_arb_formal #(
    parameter int unsigned N = 5
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic [N-1:0] req_i,
    input logic         accept_i
);

  localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned WAIT_W = $clog2(N + 1);

  logic [    N-1:0] gnt;
  logic [IDX_W-1:0] gnt_idx;
  logic             init_q = 1'b1;

  hce_rr_arb #(
      .N(N)
  ) u_dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req_i),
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

  // Position of the first requester the priority mask searches from.
  logic [    N-1:0] mask;
  logic [IDX_W-1:0] start;

  assign mask = u_dut.prio_mask_q;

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
      // The mask is the set of requesters above one index: ones from start to N - 1.
      assert ((mask == '0) || (mask == ~((N'(1) << start) - 1'b1)));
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
        assert (wait_q <= WAIT_W'(N - 1));
        assert (32'(wait_q) + distance <= N - 1);
      end
    end
  end

endmodule
