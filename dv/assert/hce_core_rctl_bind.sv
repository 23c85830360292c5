// hce_core_rctl_bind: binds the SHA-2 round-control checker into every hce_core_ctrl.
// Function : hce_core_rctl_chk on the controller's round, chaining and ROM address outputs.
// Latency  : none.
// Handshake: observes only.
bind hce_core_ctrl hce_core_rctl_chk #(
    .ROUNDS(ROUNDS)
) u_rctl_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .sha_load_i  (sha_load_o),
    .sha_step_i  (sha_step_o),
    .sha_round_i (sha_round_o),
    .chain_step_i(chain_step_o),
    .kec_round_i (kec_round_o),
    .mode64_i    (mode64_o),
    .keccak_i    (keccak_o),
    .rom_addr_i  (rom_addr_o)
);
