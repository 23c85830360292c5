// hce_keccak_masked_bind: binds the masked chi row checker into every hce_keccak_chi_masked.
// Function : hce_keccak_chi_masked_chk on each row (320 per masked round).
// Latency  : none.
// Handshake: observes only.
bind hce_keccak_chi_masked hce_keccak_chi_masked_chk u_chi_chk (
    .clk_i(clk_i),
    .en_i (en_i),
    .a0_i (a0_i),
    .a1_i (a1_i),
    .q0_i (q0_o),
    .q1_i (q1_o)
);
