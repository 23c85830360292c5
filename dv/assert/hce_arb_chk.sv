// hce_arb_chk: arbiter checker (concurrent SVA): grant validity and bounded waiting.
// Function : gnt_i only to requesters; a grant whenever something requests; a requester that
//            keeps requesting is granted before more than MAX_WAIT grants to others have been
//            accepted (N - 1 for round-robin; (N - 1) * (2^WEIGHT_W - 1) for weighted).
// Latency  : properties sampled at the rising edge of clk_i; disabled in reset.
// Handshake: observes only; accept_i marks a used grant.
module hce_arb_chk #(
    parameter int unsigned N = 4,
    parameter int unsigned MAX_WAIT = N - 1
) (
    input logic         clk_i,    // clock
    input logic         rst_ni,   // reset, active low
    input logic [N-1:0] req_i,    // requests
    input logic [N-1:0] gnt_i,    // grant
    input logic         accept_i  // the grant is used
);

  localparam int unsigned WAIT_W = $clog2(MAX_WAIT + 2);

  a_gnt_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_i & ~req_i) == '0)
  else $error("hce_arb_chk: grant to a requester that does not request");

  a_work_conserving :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|req_i) |-> (|gnt_i))
  else $error("hce_arb_chk: no grant while requests are pending");

  for (genvar i = 0; i < N; i++) begin : gen_wait
    logic [WAIT_W-1:0] wait_q;

    // Accepted grants to others while requester i keeps requesting without a grant.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q <= '0;
      end else if (!req_i[i] || gnt_i[i]) begin
        wait_q <= '0;
      end else if (accept_i && (|gnt_i) && (wait_q <= WAIT_W'(MAX_WAIT))) begin
        wait_q <= wait_q + 1'b1;
      end
    end

    a_bounded_wait :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wait_q <= WAIT_W'(MAX_WAIT))
    else $error("hce_arb_chk: requester %0d waited past the bound", i);
  end

endmodule
