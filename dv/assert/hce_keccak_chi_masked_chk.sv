// hce_keccak_chi_masked_chk: concurrent-SVA twin of the masked chi row proof.
// Function : one cycle after a load, the XOR of the row's output shares equals chi (FIPS 202
//            section 3.2.3) of the XOR of the input shares loaded, whatever the randomness
//            (the SymbiYosys proof of dv/formal/hce_keccak_chi_masked.sby states the same);
//            while the register holds, the XOR of the outputs holds too.
// Latency  : none (checks only).
// Handshake: observes only.
module hce_keccak_chi_masked_chk (
    input logic       clk_i,
    input logic       en_i,
    input logic [4:0] a0_i,
    input logic [4:0] a1_i,
    input logic [4:0] q0_i,
    input logic [4:0] q1_i
);

  function automatic logic [4:0] chi5(logic [4:0] a);
    logic [4:0] c;
    for (int unsigned x = 0; x < 5; x++) begin
      c[x] = a[x] ^ (~a[(x+1)%5] & a[(x+2)%5]);
    end
    return c;
  endfunction

  logic seen_q = 1'b0;  // a row was loaded (checker state, no reset port)
  always_ff @(posedge clk_i) begin
    if (en_i) begin
      seen_q <= 1'b1;
    end
  end

  a_chi_shares :
  assert property (@(posedge clk_i) en_i |=> ((q0_i ^ q1_i) == chi5($past(a0_i ^ a1_i))))
  else $error("masked chi row: output shares do not XOR to chi of the input shares");

  a_chi_hold :
  assert property (@(posedge clk_i) (seen_q && !en_i) |=> $stable(q0_i ^ q1_i))
  else $error("masked chi row: output shares changed without a load");

endmodule
