// hce_rr_arb: round-robin arbiter with a combinational grant.
// Function : gnt_o is the first requester at or after the rotating priority position (the one
//            after the last accepted grant), wrapping around; zero when nothing requests. The
//            priority moves past the granted requester only when accept_i is high, so an
//            unused grant does not cost the requester its turn.
// Latency  : combinational from req_i to gnt_o / gnt_idx_o; priority update at the clock edge.
// Handshake: accept_i is high in a cycle in which the current grant was used. A requester that
//            holds its request is granted within N accepted grants.
//            gnt_idx_o is IDX_W = max(1, $clog2(N)) bits and is 0 when nothing is granted.
module hce_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             clk_i,     // clock
    input  logic             rst_ni,    // asynchronous reset, active low
    input  logic [    N-1:0] req_i,     // requests
    input  logic             accept_i,  // the grant of this cycle is used
    output logic [    N-1:0] gnt_o,     // grant, one-hot or zero
    output logic [IDX_W-1:0] gnt_idx_o  // index of the granted requester
);

  if (N < 1) begin : gen_err_n
    $error("hce_rr_arb: N must be at least 1");
  end

  logic [N-1:0] prio_mask_q;  // requesters after the last accepted grant
  logic [N-1:0] prio_mask_d;
  logic [N-1:0] req_masked;
  logic [N-1:0] gnt_masked;
  logic [N-1:0] gnt_unmasked;

  // Lowest set bit of the masked requests, else of all requests.
  always_comb begin
    req_masked   = req_i & prio_mask_q;
    gnt_masked   = req_masked & (~req_masked + 1'b1);
    gnt_unmasked = req_i & (~req_i + 1'b1);
    gnt_o        = (|req_masked) ? gnt_masked : gnt_unmasked;
  end

  always_comb begin
    gnt_idx_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      gnt_idx_o |= gnt_o[i] ? IDX_W'(i) : '0;
    end
  end

  // Bits strictly above the grant: ~(gnt | (gnt - 1)).
  always_comb begin
    prio_mask_d = prio_mask_q;
    if (accept_i && (|gnt_o)) begin
      prio_mask_d = ~(gnt_o | (gnt_o - 1'b1));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prio_mask_q <= '0;
    end else begin
      prio_mask_q <= prio_mask_d;
    end
  end

endmodule
