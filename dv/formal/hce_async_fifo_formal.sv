// hce_async_fifo_formal: SymbiYosys wrapper of hce_async_fifo, two free clocks (multiclock).
// Function : wr_clk_i and rd_clk_i toggle freely (any ratio, any phase); both resets are
//            asserted together in the first step. Valid and ready are free. Properties on the
//            pointers and flags (the first four also in hce_async_fifo_chk, bound in
//            simulation): each Gray pointer is the Gray code of its binary pointer and moves by
//            at most one bit per clock edge of its domain; occupancy within 0..DEPTH; not full
//            only below DEPTH words; valid only with a word present. Invariants for the
//            induction: each synchronizer stage holds the Gray code of a pointer value between
//            the far pointer and the local view (read <= synced write <= write, in ring
//            distance), so full and empty are pessimistic but never wrong. Covers: full after a
//            pointer wrap, empty after one (mode cover, hce_async_fifo_cover.sby).
// Latency  : none (properties only).
// Handshake: none.
module hce_async_fifo_formal #(
    parameter int unsigned WIDTH = 2,
    parameter int unsigned DEPTH = 4
) (
    input logic             wr_clk_i,
    input logic             rd_clk_i,
    input logic             rst_ni,
    input logic             wr_valid_i,
    input logic [WIDTH-1:0] wr_data_i,
    input logic             rd_ready_i
);

  localparam int unsigned PTR_W = $clog2(DEPTH) + 1;

  logic             wr_ready;
  logic             rd_valid;
  logic [WIDTH-1:0] rd_data;
  logic             init_q = 1'b1;

  hce_async_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .wr_clk_i  (wr_clk_i),
      .wr_rst_ni (rst_ni),
      .wr_valid_i(wr_valid_i),
      .wr_ready_o(wr_ready),
      .wr_data_i (wr_data_i),
      .rd_clk_i  (rd_clk_i),
      .rd_rst_ni (rst_ni),
      .rd_valid_o(rd_valid),
      .rd_ready_i(rd_ready_i),
      .rd_data_o (rd_data)
  );

  function automatic logic [PTR_W-1:0] gray_to_bin(logic [PTR_W-1:0] gray);
    logic [PTR_W-1:0] bin;
    bin[PTR_W-1] = gray[PTR_W-1];
    for (int i = PTR_W - 2; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

  // Reset in the first step (either clock may tick in it).
  always_ff @(posedge wr_clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  // Pointer values before the last edge of each domain.
  logic [PTR_W-1:0] wr_gray_prev_q;
  logic [PTR_W-1:0] rd_gray_prev_q;

  always_ff @(posedge wr_clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_gray_prev_q <= '0;
    end else begin
      wr_gray_prev_q <= u_dut.wr_gray_q;
    end
  end

  always_ff @(posedge rd_clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_gray_prev_q <= '0;
    end else begin
      rd_gray_prev_q <= u_dut.rd_gray_q;
    end
  end

  // Synchronizer stages, as binary pointers.
  logic [PTR_W-1:0] wr_meta;  // write pointer, first stage in the read domain
  logic [PTR_W-1:0] wr_sync;  // write pointer as the read side sees it
  logic [PTR_W-1:0] rd_meta;  // read pointer, first stage in the write domain
  logic [PTR_W-1:0] rd_sync;  // read pointer as the write side sees it
  logic [PTR_W-1:0] occ;
  logic [PTR_W-1:0] wr_view;  // occupancy the write side sees

  assign wr_meta = gray_to_bin(
      {
        u_dut.u_sync_wr_ptr.gen_bit[2].u_sync_cell.sync_meta_q,
        u_dut.u_sync_wr_ptr.gen_bit[1].u_sync_cell.sync_meta_q,
        u_dut.u_sync_wr_ptr.gen_bit[0].u_sync_cell.sync_meta_q
      }
  );
  assign rd_meta = gray_to_bin(
      {
        u_dut.u_sync_rd_ptr.gen_bit[2].u_sync_cell.sync_meta_q,
        u_dut.u_sync_rd_ptr.gen_bit[1].u_sync_cell.sync_meta_q,
        u_dut.u_sync_rd_ptr.gen_bit[0].u_sync_cell.sync_meta_q
      }
  );
  assign wr_sync = gray_to_bin(u_dut.rd_wr_gray_sync);
  assign rd_sync = gray_to_bin(u_dut.wr_rd_gray_sync);
  assign occ = u_dut.wr_bin_q - u_dut.rd_bin_q;
  assign wr_view = u_dut.wr_bin_q - rd_sync;

  always_comb begin
    if (rst_ni && !init_q) begin
      // Properties.
      assert (u_dut.wr_gray_q == (u_dut.wr_bin_q ^ (u_dut.wr_bin_q >> 1)));
      assert (u_dut.rd_gray_q == (u_dut.rd_bin_q ^ (u_dut.rd_bin_q >> 1)));
      assert ($countones(u_dut.wr_gray_q ^ wr_gray_prev_q) <= 1);
      assert ($countones(u_dut.rd_gray_q ^ rd_gray_prev_q) <= 1);
      assert (32'(occ) <= DEPTH);
      if (wr_ready) begin
        assert (32'(occ) < DEPTH);
      end
      if (rd_valid) begin
        assert (occ != '0);
      end
      // Invariants: read <= synced write <= first stage <= write, and the write side's view of
      // the read pointer lags it, in ring distance.
      assert ((u_dut.wr_bin_q - wr_meta) <= (u_dut.wr_bin_q - wr_sync));
      assert ((u_dut.wr_bin_q - wr_sync) <= occ);
      assert ((u_dut.rd_bin_q - rd_meta) <= (u_dut.rd_bin_q - rd_sync));
      assert (32'(wr_view) <= DEPTH);
      assert ((u_dut.rd_bin_q - rd_sync) <= wr_view);
      // Reachability (hce_async_fifo_cover.sby): full after a pointer wrap, and empty again.
      cover (!wr_ready && u_dut.wr_bin_q[PTR_W-1]);
      cover (!rd_valid && u_dut.rd_bin_q[PTR_W-1] && u_dut.rd_bin_q[0]);
    end
  end

endmodule
