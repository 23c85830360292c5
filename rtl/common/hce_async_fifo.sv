// hce_async_fifo: asynchronous FIFO with Gray-coded pointers.
// Function : DEPTH flop entries written in the write domain and read in the read domain.
//            Each side keeps a binary and a Gray pointer one bit wider than the address; the
//            Gray pointer crosses through hce_sync_2ff. Full and empty compare the local Gray
//            pointer flop with the synchronizer's output flop (a few XOR gates after flops), so
//            each side moves one word per cycle while not full / not empty; the flags are
//            pessimistic only by the synchronizer delay. CLEAR: the write domain zeroes each
//            entry once the synchronized read pointer has passed it (one entry per wr_clk_i
//            cycle), and full is taken against that clear pointer, so no word stays in the
//            storage after it has been read (for key material); the storage is zero after the
//            write-domain reset.
// Latency  : write to rd_valid_o 2 to 3 rd_clk_i cycles; read to wr_ready_o 2 to 3 wr_clk_i
//            cycles (CLEAR: one more per entry cleared). First-word fall-through: rd_data_o is
//            the head entry while rd_valid_o.
// Handshake: valid/ready on both sides. DEPTH is a power of two >= 4; DEPTH 8 sustains one word
//            per cycle of the slower clock at any clock ratio. Both resets must be asserted
//            together (the crossing has no state that survives a one-sided reset).
module hce_async_fifo #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 8,
    parameter bit          CLEAR = 1'b0
) (
    // Write domain
    input  logic             wr_clk_i,    // write clock
    input  logic             wr_rst_ni,   // write reset, asynchronous, active low
    input  logic             wr_valid_i,  // word offered
    output logic             wr_ready_o,  // not full
    input  logic [WIDTH-1:0] wr_data_i,   // word
    // Read domain
    input  logic             rd_clk_i,    // read clock
    input  logic             rd_rst_ni,   // read reset, asynchronous, active low
    output logic             rd_valid_o,  // not empty
    input  logic             rd_ready_i,  // head word taken
    output logic [WIDTH-1:0] rd_data_o    // head word
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned PTR_W = ADDR_W + 1;

  if (WIDTH < 1) begin : gen_err_width
    $error("hce_async_fifo: WIDTH must be at least 1");
  end
  if (DEPTH < 4 || (DEPTH & (DEPTH - 1)) != 0) begin : gen_err_depth
    $error("hce_async_fifo: DEPTH must be a power of two and at least 4");
  end

  function automatic logic [PTR_W-1:0] bin_to_gray(logic [PTR_W-1:0] bin);
    return bin ^ (bin >> 1);
  endfunction

  // Storage: written in the write domain, read through a mux in the read domain.
  logic [WIDTH-1:0] mem_q           [DEPTH];

  // Write domain
  logic [PTR_W-1:0] wr_bin_q;
  logic [PTR_W-1:0] wr_bin_d;
  logic [PTR_W-1:0] wr_gray_q;
  logic [PTR_W-1:0] wr_gray_d;
  logic [PTR_W-1:0] wr_rd_gray_sync;
  logic             wr_full;
  logic             wr_push;

  // Read domain
  logic [PTR_W-1:0] rd_bin_q;
  logic [PTR_W-1:0] rd_bin_d;
  logic [PTR_W-1:0] rd_gray_q;
  logic [PTR_W-1:0] rd_gray_d;
  logic [PTR_W-1:0] rd_wr_gray_sync;
  logic             rd_empty;
  logic             rd_pop;

  // ---------------------------------------------------------------------------------------------
  // Write domain
  // ---------------------------------------------------------------------------------------------
  // Free-space reference: the synchronized read pointer, or with CLEAR the clear pointer that
  // follows it. An entry between the clear pointer and the synchronized read pointer has been
  // read and is zeroed before a write may reuse it, so a clear and a write never name one
  // entry.
  logic [PTR_W-1:0] wr_free_gray;

  if (CLEAR) begin : gen_clear
    logic [PTR_W-1:0] clr_bin_q;
    logic [PTR_W-1:0] clr_gray_q;

    assign wr_free_gray = clr_gray_q;

    always_ff @(posedge wr_clk_i or negedge wr_rst_ni) begin
      if (!wr_rst_ni) begin
        clr_bin_q  <= '0;
        clr_gray_q <= '0;
      end else if (clr_gray_q != wr_rd_gray_sync) begin
        clr_bin_q  <= clr_bin_q + PTR_W'(1);
        clr_gray_q <= bin_to_gray(clr_bin_q + PTR_W'(1));
      end
    end

    // A write and a clear name different entries (see above). The storage is also zeroed by
    // the write-domain reset, so it never holds a word that was not written since.
    always_ff @(posedge wr_clk_i or negedge wr_rst_ni) begin
      if (!wr_rst_ni) begin
        for (int unsigned e = 0; e < DEPTH; e++) begin
          mem_q[e] <= '0;
        end
      end else begin
        for (int unsigned e = 0; e < DEPTH; e++) begin
          if (wr_push && (wr_bin_q[ADDR_W-1:0] == ADDR_W'(e))) begin
            mem_q[e] <= wr_data_i;
          end else if ((clr_gray_q != wr_rd_gray_sync) &&
                       (clr_bin_q[ADDR_W-1:0] == ADDR_W'(e))) begin
            mem_q[e] <= '0;
          end
        end
      end
    end
  end else begin : gen_no_clear
    assign wr_free_gray = wr_rd_gray_sync;

    always_ff @(posedge wr_clk_i) begin
      if (wr_push) begin
        mem_q[wr_bin_q[ADDR_W-1:0]] <= wr_data_i;
      end
    end
  end

  // Full when the write pointer is one lap ahead of the free-space reference, which in Gray
  // code means the two top bits differ and the rest are equal.
  assign wr_full    = (wr_gray_q == {~wr_free_gray[PTR_W-1-:2], wr_free_gray[PTR_W-3:0]});
  assign wr_ready_o = ~wr_full;
  assign wr_push    = wr_valid_i & ~wr_full;

  always_comb begin
    wr_bin_d  = wr_bin_q + PTR_W'(wr_push);
    wr_gray_d = bin_to_gray(wr_bin_d);
  end

  always_ff @(posedge wr_clk_i or negedge wr_rst_ni) begin
    if (!wr_rst_ni) begin
      wr_bin_q  <= '0;
      wr_gray_q <= '0;
    end else begin
      wr_bin_q  <= wr_bin_d;
      wr_gray_q <= wr_gray_d;
    end
  end

  hce_sync_2ff #(
      .WIDTH(PTR_W)
  ) u_sync_rd_ptr (
      .clk_i (wr_clk_i),
      .rst_ni(wr_rst_ni),
      .d_i   (rd_gray_q),
      .q_o   (wr_rd_gray_sync)
  );

  // ---------------------------------------------------------------------------------------------
  // Read domain
  // ---------------------------------------------------------------------------------------------
  // Empty when the read pointer has caught up with the synchronized write pointer. The entry
  // at rd_bin_q was written at least two rd_clk_i edges before its pointer step is seen here,
  // so rd_data_o is stable while rd_valid_o is high.
  assign rd_empty   = (rd_gray_q == rd_wr_gray_sync);
  assign rd_valid_o = ~rd_empty;
  assign rd_pop     = rd_ready_i & ~rd_empty;
  assign rd_data_o  = mem_q[rd_bin_q[ADDR_W-1:0]];

  always_comb begin
    rd_bin_d  = rd_bin_q + PTR_W'(rd_pop);
    rd_gray_d = bin_to_gray(rd_bin_d);
  end

  always_ff @(posedge rd_clk_i or negedge rd_rst_ni) begin
    if (!rd_rst_ni) begin
      rd_bin_q  <= '0;
      rd_gray_q <= '0;
    end else begin
      rd_bin_q  <= rd_bin_d;
      rd_gray_q <= rd_gray_d;
    end
  end

  hce_sync_2ff #(
      .WIDTH(PTR_W)
  ) u_sync_wr_ptr (
      .clk_i (rd_clk_i),
      .rst_ni(rd_rst_ni),
      .d_i   (wr_gray_q),
      .q_o   (rd_wr_gray_sync)
  );

endmodule
