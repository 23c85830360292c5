// hce_ctx_bind: binds hce_ctx_chk into every hce_ctx_store.
// Function : request handshakes and words per port, response per READ, grants of the
//            arbitration stage, RAM port use and invalidation reports.
// Latency  : none (assertions only).
// Handshake: none. Compile with the design, assert.f and hce_ctx_chk.sv.

bind hce_ctx_store hce_ctx_chk #(
    .NUM_CORES   (NUM_CORES),
    .NUM_CONTEXTS(NUM_CONTEXTS),
    .RAM_ADDR_W  (RAM_ADDR_W)
) u_ctx_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .req_valid_i  (req_valid_i),
    .req_ready_i  (req_ready_o),
    .req_i        (req_i),
    .rsp_valid_i  (rsp_valid_o),
    .init_done_i  (init_done_o),
    .clean_i      (sw_clean),
    .rd_gnt_i     (u_arb.rd_gnt),
    .wr_gnt_i     (u_arb.wr_gnt),
    .ram_rd_en_i  (ram_rd_en),
    .ram_rd_addr_i(ram_rd_addr),
    .ram_wr_en_i  (ram_wr_en),
    .ram_wr_addr_i(ram_wr_addr),
    .inval_valid_i(inval_valid_o),
    .inval_slot_i (inval_slot_o)
);
