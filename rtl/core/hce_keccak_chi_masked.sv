// hce_keccak_chi_masked: one first-order masked chi row of Keccak-f[1600] (5 bits, two shares).
// Function : chi(a)[x] = a[x] xor (not a[x+1] and a[x+2]) on a = a0 xor a1, as a
//            domain-oriented masked AND (DOM-indep) per bit x with b = a[x+1], c = a[x+2]:
//              t0 = a0[x] xor (not b0 and c0)      t1 = a1[x] xor (b1 and c1)
//              u0 = (not b0 and c1) xor z[x]       u1 = (b1 and c0) xor z[x]
//            The NOT applies to share 0 only (not b = not b0 xor b1). t0, t1, u0 and u1 are
//            registered (the DOM register stage): a cross-domain product meets its fresh bit
//            before the register and a same-domain term only after it, so no glitch carries
//            both shares of one bit into one gate. The outputs compress the register:
//            q0 = t0 xor u0, q1 = t1 xor u1, and q0 xor q1 = chi(a0 xor a1) for every z.
// Latency  : one cycle: q0_o, q1_o give the chi of the row loaded at the last en_i.
// Handshake: none; en_i loads the register (a held register keeps q0_o, q1_o).
// Formal   : dv/formal/hce_keccak_chi_masked.sby proves the XOR of the output shares equal to
//            chi of the XOR of the input shares for every randomness (SVA twin in
//            dv/assert/hce_keccak_chi_masked_chk.sv).
module hce_keccak_chi_masked #(
    parameter int unsigned ROW = 5  // bits per row (Keccak: 5)
) (
    input  logic           clk_i,  // eclk
    input  logic           en_i,   // load the DOM register (the N cycle of a masked round)
    input  logic [ROW-1:0] a0_i,   // row, share 0 (bit x: lane x of the row)
    input  logic [ROW-1:0] a1_i,   // row, share 1
    input  logic [ROW-1:0] z_i,    // fresh randomness, one bit per AND gate
    output logic [ROW-1:0] q0_o,   // chi output, share 0 (from the register)
    output logic [ROW-1:0] q1_o    // chi output, share 1 (from the register)
);

  if (ROW != 5) begin : gen_row_err
    $error("hce_keccak_chi_masked: a Keccak chi row is 5 bits");
  end

  logic [ROW-1:0] t0_d;
  logic [ROW-1:0] t1_d;
  logic [ROW-1:0] u0_d;
  logic [ROW-1:0] u1_d;
  logic [ROW-1:0] t0_q;
  logic [ROW-1:0] t1_q;
  logic [ROW-1:0] u0_q;
  logic [ROW-1:0] u1_q;

  // Same-domain terms (one share each) and cross-domain terms (masked by z before the flop).
  always_comb begin
    for (int unsigned x = 0; x < ROW; x++) begin
      t0_d[x] = a0_i[x] ^ (~a0_i[(x+1)%ROW] & a0_i[(x+2)%ROW]);
      t1_d[x] = a1_i[x] ^ (a1_i[(x+1)%ROW] & a1_i[(x+2)%ROW]);
      u0_d[x] = (~a0_i[(x+1)%ROW] & a1_i[(x+2)%ROW]) ^ z_i[x];
      u1_d[x] = (a1_i[(x+1)%ROW] & a0_i[(x+2)%ROW]) ^ z_i[x];
    end
  end

  // DOM register stage (datapath: no reset).
  always_ff @(posedge clk_i) begin
    if (en_i) begin
      t0_q <= t0_d;
      t1_q <= t1_d;
      u0_q <= u0_d;
      u1_q <= u1_d;
    end
  end

  // Compression after the register.
  assign q0_o = t0_q ^ u0_q;
  assign q1_o = t1_q ^ u1_q;

endmodule
