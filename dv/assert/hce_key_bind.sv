// hce_key_bind: binds hce_key_chk into every hce_key_store.
// Function : load, request and beat handshakes, one answer per ACQUIRE, one-hot grants and
//            pending slots, RAM port use and kills.
// Latency  : none (assertions only).
// Handshake: none. Compile with the design, assert.f and hce_key_chk.sv.

bind hce_key_store hce_key_chk #(
    .NUM_KEYS (NUM_KEYS),
    .NUM_CORES(NUM_CORES)
) u_key_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .load_valid_i  (load_valid_i),
    .load_ready_i  (load_ready_o),
    .load_i        (load_i),
    .req_valid_i   (req_valid_i),
    .req_ready_i   (req_ready_o),
    .req_i         (req_i),
    .rsp_valid_i   (rsp_valid_o),
    .beat_valid_i  (beat_valid_o),
    .beat_ready_i  (beat_ready_i),
    .beat_i        (beat_o),
    .key_kill_i    (key_kill_o),
    .slot_pending_i(slot_pending_o),
    .init_done_i   (init_done_o),
    .op_wr_i       (op_wr),
    .op_wr_slot_i  (op_wr_addr[RamAddrW-1:3]),
    .slot_held_i   (slot_held),
    .ram_users_i   ({op_wr, fe_rd_gnt, sc_wb_gnt, sc_rd_gnt})
);
