// hce_vfy_route_bind: binds hce_vfy_route_chk into the compare-channel routing.
// Latency  : none (assertions only).
// Handshake: none. Compile with the design, hce_onehot_chk.sv and hce_vfy_route_chk.sv.

bind hce_vfy_route hce_vfy_route_chk #(
    .NUM_CORES(NUM_CORES),
    .NUM_CH   (NUM_CH)
) u_vfy_route_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .cl_valid_i   (cl_valid_i),
    .hit_prm_i    (hit_prm),
    .hit_cpy_i    (hit_cpy),
    .alloc_valid_i(alloc_valid_i),
    .alloc_i      (alloc_i),
    .busy_i       (busy_o),
    .rec_i        (rec_q)
);
