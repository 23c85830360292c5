// hce_sync_fifo_formal: SymbiYosys wrapper of hce_sync_fifo (immediate assertions only).
// Function : the input side (valid, data) and out_ready_i are free but follow the valid/ready
//            rule (a stalled offer is held); reset in the first cycle and at any later time.
//            Properties (the first four also in hce_fifo_chk with MODEL = 1 and hce_hs_chk,
//            bound in simulation): occupancy within 0..DEPTH; count_o equal to an occupancy
//            model; in_ready_o == not full and out_valid_o == not empty; a stalled output
//            is held. Data: one word, chosen freely among the pushes, leaves after exactly the
//            words pushed before it and with its own value (order and integrity). Pointer and
//            storage invariants make the proof inductive.
// Latency  : none (properties only).
// Handshake: none.
module hce_sync_fifo_formal #(
    parameter int unsigned WIDTH = 2,
    parameter int unsigned DEPTH = 3
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             in_valid_i,
    input logic [WIDTH-1:0] in_data_i,
    input logic             out_ready_i,
    input logic             track_i       // selects the pushed word to follow
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic               in_ready;
  logic               out_valid;
  logic [  WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;
  logic               init_q = 1'b1;
  logic               push;
  logic               pop;

  hce_sync_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data),
      .count_o    (count)
  );

  assign push = in_valid_i & in_ready;
  assign pop  = out_valid & out_ready_i;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // Environment: reset first; the sender holds a stalled offer.
  logic             past_stall_q;
  logic [WIDTH-1:0] past_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_stall_q <= 1'b0;
      past_data_q  <= '0;
    end else begin
      past_stall_q <= in_valid_i & ~in_ready;
      past_data_q  <= in_data_i;
    end
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
    if (rst_ni && past_stall_q) begin
      assume (in_valid_i && in_data_i == past_data_q);
    end
  end

  // Occupancy model and a stalled output.
  logic [COUNT_W-1:0] occ_q;
  logic               out_stall_q;
  logic [  WIDTH-1:0] out_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occ_q       <= '0;
      out_stall_q <= 1'b0;
      out_data_q  <= '0;
    end else begin
      occ_q       <= occ_q + COUNT_W'(push) - COUNT_W'(pop);
      out_stall_q <= out_valid & ~out_ready_i;
      out_data_q  <= out_data;
    end
  end

  // One followed word: its value and the number of words ahead of it.
  logic               track_q;
  logic [  WIDTH-1:0] track_data_q;
  logic [COUNT_W-1:0] track_ahead_q;
  logic [ ADDR_W-1:0] track_addr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_q       <= 1'b0;
      track_data_q  <= '0;
      track_ahead_q <= '0;
    end else if (!track_q) begin
      if (push && track_i) begin
        track_q       <= 1'b1;
        track_data_q  <= in_data_i;
        track_ahead_q <= occ_q - COUNT_W'(pop);
      end
    end else if (pop) begin
      if (track_ahead_q == '0) begin
        track_q <= 1'b0;
      end else begin
        track_ahead_q <= track_ahead_q - 1'b1;
      end
    end
  end

  always_comb begin
    if (32'(u_dut.rd_ptr_q) + 32'(track_ahead_q) >= DEPTH) begin
      track_addr = ADDR_W'(32'(u_dut.rd_ptr_q) + 32'(track_ahead_q) - DEPTH);
    end else begin
      track_addr = ADDR_W'(32'(u_dut.rd_ptr_q) + 32'(track_ahead_q));
    end
  end

  always_comb begin
    if (rst_ni && !init_q) begin
      assert (32'(count) <= DEPTH);
      assert (count == occ_q);
      assert (in_ready == (32'(count) != DEPTH));
      assert (out_valid == (count != '0));
      if (out_stall_q) begin
        assert (out_valid && out_data == out_data_q);
      end
      // Invariants: pointers in range and apart by the occupancy.
      assert (32'(u_dut.rd_ptr_q) < DEPTH && 32'(u_dut.wr_ptr_q) < DEPTH);
      assert ((32'(u_dut.rd_ptr_q) + 32'(count)) % DEPTH == 32'(u_dut.wr_ptr_q));
      if (track_q) begin
        assert (track_ahead_q < count);
        assert (u_dut.mem_q[track_addr] == track_data_q);
        if (track_ahead_q == '0) begin
          assert (out_valid && out_data == track_data_q);
        end
      end
    end
  end

endmodule
