// hce_sync_fifo: single-clock flop FIFO, first-word fall-through.
// Function : DEPTH flop entries (any DEPTH >= 1) with wrap-around read and write pointers and
//            an occupancy counter. in_ready_o and out_valid_o come from flops only (no path
//            from out_ready_i to in_ready_o), so a full FIFO accepts again one cycle after a
//            read.
// Latency  : a word written into an empty FIFO is on out_data_o in the next cycle. One word
//            in and one out per cycle; DEPTH >= 2 sustains full throughput, DEPTH 1 half.
// Handshake: valid/ready on both sides; count_o is the number of stored words.
module hce_sync_fifo #(
    parameter  int unsigned WIDTH   = 32,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk_i,        // clock
    input  logic               rst_ni,       // asynchronous reset, active low
    // Input
    input  logic               in_valid_i,   // word offered
    output logic               in_ready_o,   // not full
    input  logic [  WIDTH-1:0] in_data_i,    // word
    // Output
    output logic               out_valid_o,  // not empty
    input  logic               out_ready_i,  // head word taken
    output logic [  WIDTH-1:0] out_data_o,   // head word
    // Status
    output logic [COUNT_W-1:0] count_o       // stored words
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  if (WIDTH < 1) begin : gen_err_width
    $error("hce_sync_fifo: WIDTH must be at least 1");
  end
  if (DEPTH < 1) begin : gen_err_depth
    $error("hce_sync_fifo: DEPTH must be at least 1");
  end

  logic [  WIDTH-1:0] mem_q    [DEPTH];
  logic [ ADDR_W-1:0] wr_ptr_q;
  logic [ ADDR_W-1:0] wr_ptr_d;
  logic [ ADDR_W-1:0] rd_ptr_q;
  logic [ ADDR_W-1:0] rd_ptr_d;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] count_d;
  logic               full_q;
  logic               full_d;
  logic               empty_q;
  logic               empty_d;
  logic               push;
  logic               pop;

  assign in_ready_o = ~full_q;
  assign out_valid_o = ~empty_q;
  assign out_data_o = mem_q[rd_ptr_q];
  assign count_o = count_q;
  assign push = in_valid_i & ~full_q;
  assign pop = out_ready_i & ~empty_q;

  // Pointers wrap at DEPTH - 1 (DEPTH need not be a power of two).
  always_comb begin
    wr_ptr_d = wr_ptr_q;
    if (push) begin
      wr_ptr_d = (wr_ptr_q == LAST_ADDR) ? '0 : wr_ptr_q + 1'b1;
    end
  end

  always_comb begin
    rd_ptr_d = rd_ptr_q;
    if (pop) begin
      rd_ptr_d = (rd_ptr_q == LAST_ADDR) ? '0 : rd_ptr_q + 1'b1;
    end
  end

  // Occupancy and the flags, registered so that the ready and valid outputs come from flops.
  always_comb begin
    count_d = count_q;
    if (push && !pop) begin
      count_d = count_q + 1'b1;
    end else if (pop && !push) begin
      count_d = count_q - 1'b1;
    end
    full_d  = (count_d == FULL_COUNT);
    empty_d = (count_d == '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
      full_q   <= 1'b0;
      empty_q  <= 1'b1;
    end else begin
      wr_ptr_q <= wr_ptr_d;
      rd_ptr_q <= rd_ptr_d;
      count_q  <= count_d;
      full_q   <= full_d;
      empty_q  <= empty_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[wr_ptr_q] <= in_data_i;
    end
  end

endmodule
