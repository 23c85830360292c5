// hce_key_load_arb_bind: binds hce_key_load_arb_chk into every hce_key_load_arb.
// Function : key-load arbiter properties (see the checker).
// Latency  : none (assertions only).
// Handshake: none. Compile with the design, assert.f and hce_key_load_arb_chk.sv.

bind hce_key_load_arb hce_key_load_arb_chk #(
    .NUM_KEYS(NUM_KEYS)
) u_key_load_arb_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .sb_valid_i    (sb_valid_i),
    .sb_ready_i    (sb_ready_o),
    .sb_i          (sb_i),
    .sb_reg_valid_i(sb_reg_valid_q),
    .sb_reg_i      (sb_reg_q),
    .sb_out_i      (sb_out),
    .csr_valid_i   (csr_valid_i),
    .csr_ready_i   (csr_ready_o),
    .csr_i         (csr_i),
    .refused_i     (refused_o),
    .fifo_valid_i  (fifo_valid_o),
    .fifo_ready_i  (fifo_ready_i),
    .fifo_i        (fifo_o)
);
