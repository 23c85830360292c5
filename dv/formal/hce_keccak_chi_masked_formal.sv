// hce_keccak_chi_masked_formal: SymbiYosys wrapper of hce_keccak_chi_masked (immediate
// assertions only).
// Function : the two input shares, the randomness and the load enable are free inputs in every
//            cycle. A reference register takes chi(a0 xor a1) (FIPS 202 section 3.2.3) when the
//            row loads; once a row was loaded the XOR of the output shares must equal it, for
//            every value of the randomness. The same property is concurrent SVA in
//            hce_keccak_chi_masked_chk (bound in the core bench).
// Latency  : none (properties only).
// Handshake: none.
module hce_keccak_chi_masked_formal (
    input logic       clk_i,
    input logic       en_i,
    input logic [4:0] a0_i,
    input logic [4:0] a1_i,
    input logic [4:0] z_i
);

  logic [4:0] q0;
  logic [4:0] q1;
  logic [4:0] a;
  logic [4:0] chi_ref;
  logic [4:0] ref_q;
  logic       loaded_q = 1'b0;

  hce_keccak_chi_masked u_dut (
      .clk_i(clk_i),
      .en_i (en_i),
      .a0_i (a0_i),
      .a1_i (a1_i),
      .z_i  (z_i),
      .q0_o (q0),
      .q1_o (q1)
  );

  assign a = a0_i ^ a1_i;

  always_comb begin
    for (int unsigned x = 0; x < 5; x++) begin
      chi_ref[x] = a[x] ^ (~a[(x+1)%5] & a[(x+2)%5]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      ref_q    <= chi_ref;
      loaded_q <= 1'b1;
    end
  end

  always_comb begin
    if (loaded_q) begin
      assert ((q0 ^ q1) == ref_q);
    end
  end

endmodule
