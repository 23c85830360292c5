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
    for (int unsigned bit_i = 0; bit_i < 5; bit_i++) begin
      c[bit_i] = a[bit_i] ^ (~a[(bit_i+1)%5] & a[(bit_i+2)%5]);
    end
    return c;
  endfunction

  a_chi_shares :
  assert property (@(posedge clk_i) en_i |=> ((q0_i ^ q1_i) == chi5($past(a0_i ^ a1_i))))
  else $error("masked chi row: output shares do not XOR to chi of the input shares");

  a_chi_hold :
  assert property (@(posedge clk_i) !en_i |=> $stable(q0_i ^ q1_i))
  else $error("masked chi row: output shares changed without a load");

endmodule
