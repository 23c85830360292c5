// hce_rdma_out: output buffer of one read-DMA stream with release credits.
// Function : a DEPTH-entry FIFO of realigned beats (meta and data) towards the stream's
//            read-data FIFO, and a credit counter that the release arbiter takes from when it
//            starts a beat that will be written here. A credit returns when a beat leaves, so
//            the FIFO never overflows and a stalled stream only stops its own releases.
// Latency  : a beat written into the empty buffer is on out_valid_o in the same cycle (it
//            bypasses the FIFO, and enters it only if out_ready_i is low); otherwise it waits
//            behind the buffered beats. DEPTH 4 covers the release round trip (select, RAM,
//            decode, write, pop), so one stream alone can release one beat per cycle.
// Handshake: wr_valid_i has no ready: the caller holds a credit for every write.
//            out_valid_o/out_ready_i towards the read-data FIFO.
module hce_rdma_out
  import hce_pkg::*;
#(
    parameter int unsigned AXI_DATA_W = 128,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                          clk_i,          // aclk
    input  logic                          rst_ni,         // aclk reset, active low
    // Credits to the release arbiter
    output logic                          credit_o,       // a credit is available
    input  logic                          credit_take_i,  // a credit is used this cycle
    // Beat write from the release pipeline
    input  logic                          wr_valid_i,     // write a beat (credit held)
    input  hce_rd_meta_t                  wr_meta_i,      // beat meta
    input  logic         [AXI_DATA_W-1:0] wr_data_i,      // beat data
    // Stream output
    output logic                          out_valid_o,    // beat offered
    input  logic                          out_ready_i,    // beat taken
    output hce_rd_meta_t                  out_meta_o,     // beat meta
    output logic         [AXI_DATA_W-1:0] out_data_o,     // beat data, byte 0 in bits 7:0
    // Status for checkers
    output logic         [   COUNT_W-1:0] credit_cnt_o    // credits available
);

  typedef struct packed {
    hce_rd_meta_t          meta;
    logic [AXI_DATA_W-1:0] data;
  } beat_t;

  beat_t wr_beat;
  beat_t fifo_beat;
  beat_t out_beat;
  logic  pop;
  logic  fifo_ready;
  logic  fifo_valid;
  logic  fifo_push;
  logic  bypass;

  assign wr_beat.meta = wr_meta_i;
  assign wr_beat.data = wr_data_i;

  hce_sync_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (fifo_push),
      .in_ready_o (fifo_ready),
      .in_data_i  (wr_beat),
      .out_valid_o(fifo_valid),
      .out_ready_i(out_ready_i && fifo_valid),
      .out_data_o (fifo_beat),
      .count_o    ()
  );

  // With the buffer empty the written beat is offered at once; it is stored only if it is not
  // taken in that cycle, so a stalled offer is held from the buffer from the next cycle on.
  assign bypass      = !fifo_valid && wr_valid_i;
  assign fifo_push   = wr_valid_i && !(bypass && out_ready_i);
  assign out_valid_o = fifo_valid || wr_valid_i;
  assign out_beat    = fifo_valid ? fifo_beat : wr_beat;
  assign pop         = out_valid_o && out_ready_i;
  assign out_meta_o  = out_beat.meta;
  assign out_data_o  = out_beat.data;

  hce_credit_cnt #(
      .MAX (DEPTH),
      .INIT(DEPTH)
  ) u_credit (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .take_i (credit_take_i),
      .give_i (pop),
      .avail_o(credit_o),
      .count_o(credit_cnt_o)
  );

  // fifo_ready is only observed by the bound checkers: the credits guarantee room.
  logic unused_fifo_ready;
  assign unused_fifo_ready = fifo_ready;

endmodule
