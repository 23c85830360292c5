// hce_rdma_split: command FIFO and burst splitter of one read-DMA stream.
// Function : queues the stream's commands (start address and last byte address) and cuts the
//            head command into bursts that never cross a 16-beat-aligned block (256 bytes at
//            128-bit data, 128 bytes at 64-bit), so no burst is longer than 16 beats and none
//            crosses a 4 KiB boundary. The first and last bursts of a command may be short.
//            Each burst carries the command's realignment data (start offset, flush beat and
//            final-beat byte count) for the release pipeline. A spill read (node-stack fill)
//            is not loaded before spill_seq_ok(spill_done_i, its spill_seq): it waits at the
//            head of this stream's queue, and the stream's later commands wait behind it (the
//            stream's order); other streams' queues go on.
// Latency  : a command offered to an idle splitter with an empty FIFO is loaded at once (it
//            bypasses the FIFO) and offers its first burst in the next cycle; one burst per
//            cycle while burst_take_i is high.
// Handshake: cmd_valid_i/cmd_ready_o; burst_valid_o is held with burst_o stable until
//            burst_take_i (the issue arbiter's grant when it is used).
module hce_rdma_split
  import hce_pkg::*;
  import hce_dma_pkg::*;
#(
    parameter int unsigned AXI_DATA_W = 128,
    parameter int unsigned CMD_DEPTH  = 4
) (
    input  logic                         clk_i,          // aclk
    input  logic                         rst_ni,         // aclk reset, active low
    // Commands of this stream
    input  logic                         cmd_valid_i,    // command offered
    output logic                         cmd_ready_o,    // command FIFO not full
    input  logic            [ADDR_W-1:0] cmd_addr_i,     // first byte address
    input  logic            [ADDR_W-1:0] cmd_end_i,      // last byte address (addr + len - 1)
    input  logic                         cmd_spill_i,    // spill read: wait for its spill write
    input  logic            [       7:0] cmd_seq_i,      // spill bursts that must be complete
    // Spill BRESPs taken for this stream's core (write DMA)
    input  logic            [       7:0] spill_done_i,   // wraps at 256
    // Bursts to the issue arbiter
    output logic                         burst_valid_o,  // a burst is ready
    input  logic                         burst_take_i,   // the burst was issued
    output hce_rdma_burst_t              burst_o         // the burst
);

  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;
  localparam int unsigned BEAT_LOG2 = $clog2(BEAT_BYTES);
  localparam int unsigned BLK_LOG2 = BEAT_LOG2 + $clog2(BURST_BEATS);
  localparam int unsigned BLK_HI_W = ADDR_W - BLK_LOG2;

  if (AXI_DATA_W != 64 && AXI_DATA_W != 128) begin : gen_err_data_w
    $error("hce_rdma_split: AXI_DATA_W must be 64 or 128");
  end

  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [ADDR_W-1:0] last;
    logic              spill;
    logic [7:0]        seq;
  } cmd_entry_t;

  cmd_entry_t                      cmd_in;
  cmd_entry_t                      fifo_head;
  cmd_entry_t                      head;  // next command: the FIFO head, or the input if empty
  logic                            head_valid;
  logic                            head_ok;  // not a spill read, or its spill write is done
  logic                            fifo_valid;
  logic                            fifo_push;
  logic                            fifo_pop;

  logic                            act_q;
  logic                            act_d;
  logic       [        ADDR_W-1:0] cur_q;
  logic       [        ADDR_W-1:0] cur_d;
  logic       [ADDR_W-1:BEAT_LOG2] end_q;  // last beat address of the active command
  logic       [    BEAT_OFF_W-1:0] off_q;
  logic                            flush_q;
  logic       [     BEAT_NB_W-1:0] tail_nb_q;
  logic                            load;

  logic       [    BEAT_OFF_W-1:0] head_off;
  logic       [    BEAT_OFF_W-1:0] head_end_off;
  logic       [    BEAT_OFF_W-1:0] head_nb_m1;
  logic                            head_flush;

  logic                            blk_is_last;
  logic       [   BURST_LEN_W-1:0] beat_first;
  logic       [   BURST_LEN_W-1:0] beat_last;
  logic       [      BLK_HI_W-1:0] blk_next;

  // ---------------------------------------------------------------------------------------------
  // Command FIFO. With the FIFO empty the offered command is the next one and is loaded without
  // entering the FIFO when the splitter can load; otherwise it is queued. Order is kept because
  // the input is used only while the FIFO is empty.
  // ---------------------------------------------------------------------------------------------
  assign cmd_in.addr  = cmd_addr_i;
  assign cmd_in.last  = cmd_end_i;
  assign cmd_in.spill = cmd_spill_i;
  assign cmd_in.seq   = cmd_seq_i;
  assign head         = fifo_valid ? fifo_head : cmd_in;
  assign head_valid   = fifo_valid || cmd_valid_i;
  // spill_done_i only counts up, so a head once released stays released until it is loaded.
  assign head_ok      = !head.spill || spill_seq_ok(spill_done_i, head.seq);
  assign fifo_push    = cmd_valid_i && (fifo_valid || !load);

  hce_sync_fifo #(
      .WIDTH($bits(cmd_entry_t)),
      .DEPTH(CMD_DEPTH)
  ) u_cmd_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (fifo_push),
      .in_ready_o (cmd_ready_o),
      .in_data_i  (cmd_in),
      .out_valid_o(fifo_valid),
      .out_ready_i(fifo_pop),
      .out_data_o (fifo_head),
      .count_o    ()
  );

  // ---------------------------------------------------------------------------------------------
  // Realignment data of the head command, computed once when it is loaded.
  // A command with a non-zero start offset whose last raw beat holds more bytes than the offset
  // produces one output beat more than raw beats minus one: that beat is the flush beat.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    head_off     = BEAT_OFF_W'(head.addr[BEAT_LOG2-1:0]);
    head_end_off = BEAT_OFF_W'(head.last[BEAT_LOG2-1:0]);
    head_nb_m1   = BEAT_OFF_W'(head_end_off - head_off) & BEAT_OFF_W'(BEAT_BYTES - 1);
    head_flush   = (head_off != '0) && (head_end_off >= head_off);
  end

  // ---------------------------------------------------------------------------------------------
  // Burst of the active command: from cur_q to the end of its block or the command end.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    blk_is_last = (cur_q[ADDR_W-1:BLK_LOG2] == end_q[ADDR_W-1:BLK_LOG2]);
    beat_first  = BURST_LEN_W'(cur_q[BLK_LOG2-1:BEAT_LOG2]);
    beat_last   = blk_is_last ? BURST_LEN_W'(end_q[BLK_LOG2-1:BEAT_LOG2]) : '1;
    blk_next    = cur_q[ADDR_W-1:BLK_LOG2] + 1'b1;
  end

  always_comb begin
    burst_o.addr    = cur_q;
    burst_o.len     = beat_last - beat_first;
    burst_o.last    = blk_is_last;
    burst_o.off     = off_q;
    burst_o.flush   = flush_q;
    burst_o.tail_nb = tail_nb_q;
  end

  assign burst_valid_o = act_q;

  // Load the next command when idle or when the active command's last burst is taken.
  assign load          = head_valid && head_ok && (!act_q || (burst_take_i && blk_is_last));
  assign fifo_pop      = load && fifo_valid;

  always_comb begin
    act_d = act_q;
    if (load) begin
      act_d = 1'b1;
    end else if (burst_take_i && blk_is_last) begin
      act_d = 1'b0;
    end
  end

  always_comb begin
    cur_d = cur_q;
    if (load) begin
      cur_d = head.addr;
    end else if (burst_take_i) begin
      cur_d = {blk_next, BLK_LOG2'(0)};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_q <= 1'b0;
    end else begin
      act_q <= act_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load || burst_take_i) begin
      cur_q <= cur_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      end_q     <= head.last[ADDR_W-1:BEAT_LOG2];
      off_q     <= head_off;
      flush_q   <= head_flush;
      tail_nb_q <= BEAT_NB_W'(head_nb_m1) + 1'b1;
    end
  end

endmodule
