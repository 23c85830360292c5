// hce_async_fifo_bind: binds hce_async_fifo_chk into every asynchronous FIFO: pointer and flag
// properties, proved by dv/formal/hce_async_fifo_formal.
// Latency  : none (assertions only).
// Handshake: none. Compile with the design and hce_async_fifo_chk.sv.

bind hce_async_fifo hce_async_fifo_chk #(
    .DEPTH(DEPTH)
) u_async_fifo_chk (
    .wr_clk_i  (wr_clk_i),
    .wr_rst_ni (wr_rst_ni),
    .rd_clk_i  (rd_clk_i),
    .rd_rst_ni (rd_rst_ni),
    .wr_bin_i  (wr_bin_q),
    .wr_gray_i (wr_gray_q),
    .rd_bin_i  (rd_bin_q),
    .rd_gray_i (rd_gray_q),
    .wr_ready_i(wr_ready_o),
    .rd_valid_i(rd_valid_o)
);
