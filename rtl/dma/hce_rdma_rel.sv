// hce_rdma_rel: in-order release and byte realignment of the read DMA.
// Function : keeps each stream's reorder-buffer slots in issue order and, among the streams
//            whose next raw beat (in the head slot) has been written and whose output has a
//            credit, picks one per cycle round robin and reads that beat from the reorder
//            buffer. Two cycles later (RAM cycle, registered SECDED decode) a barrel shifter
//            combines the raw beat with the stream's previous raw beat so that output bytes are
//            packed from byte 0, and writes the result into the stream's output buffer (the
//            shifter's register).
//            Poison (bus error bit stored with the beat, or an uncorrectable ECC error) marks
//            the output beat that holds bytes of the failing raw beat and every later beat of
//            the command. A command with an unaligned start may need one output-only flush
//            beat after its last raw beat; it uses a pipeline cycle without a RAM read.
// Latency  : a beat selected in cycle 0 is valid at the stream output in cycle 2 (RAM, decode,
//            then the shift, passed on by an empty output buffer); one beat per cycle in total,
//            and per stream while its output drains.
// Handshake: slot_push_valid_i has no ready (the issuer never gives a stream more slots than
//            its FIFO holds); slot_free_valid_o pulses when the last beat of a slot is read,
//            after which the slot may be written again from the next cycle.
module hce_rdma_rel
  import hce_pkg::*;
  import hce_dma_pkg::*;
#(
    parameter int unsigned AXI_DATA_W = 128,
    parameter int unsigned NUM_STREAMS = 8,
    parameter int unsigned NUM_SLOTS = 16,
    parameter int unsigned STREAM_CAP = 8,
    parameter int unsigned OUT_DEPTH = 4,
    localparam int unsigned STREAM_IDX_W = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1,
    localparam int unsigned SLOT_W = (NUM_SLOTS > 1) ? $clog2(NUM_SLOTS) : 1,
    localparam int unsigned RAM_ADDR_W = SLOT_W + BURST_LEN_W,
    localparam int unsigned RAM_DATA_W = AXI_DATA_W + 1
) (
    input logic clk_i,  // aclk
    input logic rst_ni,  // aclk reset, active low
    // Slots in issue order, from the issue arbiter
    input logic slot_push_valid_i,  // a burst was issued
    input logic [STREAM_IDX_W-1:0] slot_push_stream_i,  // its stream
    input hce_rdma_slot_t slot_push_i,  // its slot entry
    input logic [NUM_SLOTS-1:0] slot_filled_i,  // slot received RLAST
    input logic [NUM_SLOTS-1:0][BURST_LEN_W-1:0] slot_wr_cnt_i,  // beats written before RLAST
    output logic slot_free_valid_o,  // slot fully read
    output logic [SLOT_W-1:0] slot_free_o,  // the slot
    output logic [STREAM_IDX_W-1:0] slot_free_stream_o,  // its stream
    // Reorder-buffer read port
    output logic ram_rd_en_o,  // read a raw beat
    output logic [RAM_ADDR_W-1:0] ram_rd_addr_o,  // {slot, beat}
    input logic [RAM_DATA_W-1:0] ram_rd_data_i,  // {bus error, data}
    input logic ram_rd_uncorr_i,  // uncorrectable error
    // Stream outputs
    output logic [NUM_STREAMS-1:0] out_valid_o,  // beat offered
    input logic [NUM_STREAMS-1:0] out_ready_i,  // beat taken
    output hce_rd_meta_t out_meta_o[NUM_STREAMS],  // beat meta
    output logic [AXI_DATA_W-1:0] out_data_o[NUM_STREAMS]  // beat data
);

  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);

  if (STREAM_CAP < 1 || STREAM_CAP > NUM_SLOTS) begin : gen_err_cap
    $error("hce_rdma_rel: STREAM_CAP must be 1..NUM_SLOTS");
  end

  // Release operation in flight through the RAM and decode stages.
  typedef struct packed {
    logic                    valid;
    logic [STREAM_IDX_W-1:0] stream;
    logic                    flush;     // output-only beat: no RAM read
    logic                    emit;      // writes an output beat
    logic                    last_out;  // final output beat of the command
    logic [BEAT_NB_W-1:0]    nb;        // valid bytes of the output beat
    logic [BEAT_OFF_W-1:0]   off;       // command start offset (shift amount)
  } rel_op_t;

  hce_rdma_slot_t sf_head[NUM_STREAMS];
  logic [NUM_STREAMS-1:0] sf_valid;
  logic [NUM_STREAMS-1:0] sf_pop;
  logic [NUM_STREAMS-1:0] sf_push;

  logic [BURST_LEN_W-1:0] beat_q[NUM_STREAMS];
  logic [NUM_STREAMS-1:0] first_raw_q;  // next raw beat is the first of a command
  logic [NUM_STREAMS-1:0] flush_pend_q;  // the flush beat of the last command is due
  logic [BEAT_OFF_W-1:0] fl_off_q[NUM_STREAMS];
  logic [BEAT_NB_W-1:0] fl_nb_q[NUM_STREAMS];
  logic [NUM_STREAMS-1:0] sticky_q;  // poison seen in the current command
  logic [NUM_STREAMS-1:0] sticky_bus_q;  // that poison came from the bus
  logic [AXI_DATA_W-1:0] carry_q[NUM_STREAMS];

  logic [NUM_STREAMS-1:0] credit;
  logic [NUM_STREAMS-1:0] credit_take;
  logic [NUM_STREAMS-1:0] emit_head;
  logic [NUM_STREAMS-1:0] head_written;
  logic [NUM_STREAMS-1:0] eligible;
  logic [NUM_STREAMS-1:0] gnt;
  logic [STREAM_IDX_W-1:0] gnt_idx;
  logic go;

  hce_rdma_slot_t sel_head;
  logic sel_flush;
  logic [BURST_LEN_W-1:0] sel_beat;
  logic sel_slot_last;
  logic sel_raw_last;
  rel_op_t op_s0;
  rel_op_t op_s1_q;
  rel_op_t op_s2_q;

  logic [AXI_DATA_W-1:0] raw_s2;
  logic raw_bus_s2;
  logic [AXI_DATA_W-1:0] carry_s2;
  logic [2*AXI_DATA_W-1:0] pair_s2;
  logic [AXI_DATA_W-1:0] pair_shift_s2;
  logic [AXI_DATA_W-1:0] aligned_s2;
  logic beat_err_s2;
  logic err_bus_s2;
  logic sticky_s2;
  hce_rd_meta_t meta_s2;
  logic [NUM_STREAMS-1:0] out_wr_s2;

  // ---------------------------------------------------------------------------------------------
  // Per-stream slot order and output buffers
  // ---------------------------------------------------------------------------------------------
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : gen_stream
    logic [OUT_CNT_W-1:0] credit_cnt;

    assign sf_push[s] = slot_push_valid_i && (slot_push_stream_i == STREAM_IDX_W'(s));

    hce_sync_fifo #(
        .WIDTH($bits(hce_rdma_slot_t)),
        .DEPTH(STREAM_CAP)
    ) u_slot_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (sf_push[s]),
        .in_ready_o (),
        .in_data_i  (slot_push_i),
        .out_valid_o(sf_valid[s]),
        .out_ready_i(sf_pop[s]),
        .out_data_o (sf_head[s]),
        .count_o    ()
    );

    hce_rdma_out #(
        .AXI_DATA_W(AXI_DATA_W),
        .DEPTH     (OUT_DEPTH)
    ) u_out (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .credit_o     (credit[s]),
        .credit_take_i(credit_take[s]),
        .wr_valid_i   (out_wr_s2[s]),
        .wr_meta_i    (meta_s2),
        .wr_data_i    (aligned_s2),
        .out_valid_o  (out_valid_o[s]),
        .out_ready_i  (out_ready_i[s]),
        .out_meta_o   (out_meta_o[s]),
        .out_data_o   (out_data_o[s]),
        .credit_cnt_o (credit_cnt)
    );

    logic unused_credit_cnt;
    assign unused_credit_cnt = ^{credit_cnt, gnt[s]};
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 0: eligibility and round-robin selection
  // A head raw beat that writes no output (the first raw beat of an unaligned command) needs no
  // credit; a flush beat needs a credit but no slot.
  // ---------------------------------------------------------------------------------------------
  // A head raw beat is readable once it is written: beats of one burst (one ID) arrive in order,
  // so beat b of the head slot is in the buffer when the slot is complete or more than b of its
  // beats have been written (a write is visible to a read in the next cycle). Release thus
  // follows the R beats of the head slot without waiting for RLAST.
  always_comb begin
    for (int unsigned s = 0; s < NUM_STREAMS; s++) begin
      head_written[s] = slot_filled_i[sf_head[s].slot[SLOT_W-1:0]] ||
          (beat_q[s] < slot_wr_cnt_i[sf_head[s].slot[SLOT_W-1:0]]);
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < NUM_STREAMS; s++) begin
      emit_head[s] = (sf_head[s].off == '0) || !first_raw_q[s];
      if (flush_pend_q[s]) begin
        eligible[s] = credit[s];
      end else begin
        eligible[s] = sf_valid[s] && head_written[s] && (!emit_head[s] || credit[s]);
      end
    end
  end

  assign go = |eligible;

  hce_rr_arb #(
      .N(NUM_STREAMS)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (eligible),
      .accept_i (go),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx)
  );

  always_comb begin
    sel_head      = sf_head[gnt_idx];
    sel_flush     = flush_pend_q[gnt_idx];
    sel_beat      = beat_q[gnt_idx];
    sel_slot_last = (sel_beat == sel_head.len);
    sel_raw_last  = sel_slot_last && sel_head.last;
  end

  always_comb begin
    op_s0.valid    = go;
    op_s0.stream   = gnt_idx;
    op_s0.flush    = sel_flush;
    op_s0.emit     = sel_flush || emit_head[gnt_idx];
    op_s0.last_out = sel_flush || (sel_raw_last && !sel_head.flush);
    op_s0.off      = sel_flush ? fl_off_q[gnt_idx] : sel_head.off;
    if (sel_flush) begin
      op_s0.nb = fl_nb_q[gnt_idx];
    end else if (sel_raw_last && !sel_head.flush) begin
      op_s0.nb = sel_head.tail_nb;
    end else begin
      op_s0.nb = BEAT_NB_W'(BEAT_BYTES);
    end
  end

  assign ram_rd_en_o   = go && !sel_flush;
  assign ram_rd_addr_o = {sel_head.slot[SLOT_W-1:0], sel_beat};

  always_comb begin
    sf_pop      = '0;
    credit_take = '0;
    if (go) begin
      sf_pop[gnt_idx]      = !sel_flush && sel_slot_last;
      credit_take[gnt_idx] = op_s0.emit;
    end
  end

  assign slot_free_valid_o  = go && !sel_flush && sel_slot_last;
  assign slot_free_o        = sel_head.slot[SLOT_W-1:0];
  assign slot_free_stream_o = gnt_idx;

  // Per-stream release position.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < NUM_STREAMS; s++) begin
        beat_q[s] <= '0;
      end
      first_raw_q  <= '1;
      flush_pend_q <= '0;
    end else if (go) begin
      if (sel_flush) begin
        flush_pend_q[gnt_idx] <= 1'b0;
      end else begin
        beat_q[gnt_idx]       <= sel_slot_last ? '0 : sel_beat + 1'b1;
        first_raw_q[gnt_idx]  <= sel_raw_last;
        flush_pend_q[gnt_idx] <= sel_raw_last && sel_head.flush;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (go && !sel_flush && sel_raw_last) begin
      fl_off_q[gnt_idx] <= sel_head.off;
      fl_nb_q[gnt_idx]  <= sel_head.tail_nb;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stages 1 and 2: RAM read and registered decode (inside the ECC RAM), operation alongside
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_s1_q <= '0;
      op_s2_q <= '0;
    end else begin
      op_s1_q <= op_s0;
      op_s2_q <= op_s1_q;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 2: realignment and poison; the stream's output buffer registers the result.
  // Output beat i of a command with start offset off is bytes off..BEAT_BYTES-1 of raw beat i
  // (held in carry_q) followed by bytes 0..off-1 of raw beat i+1.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    raw_s2        = ram_rd_data_i[AXI_DATA_W-1:0];
    raw_bus_s2    = ram_rd_data_i[AXI_DATA_W];
    carry_s2      = carry_q[op_s2_q.stream];
    pair_s2       = {raw_s2, carry_s2};
    pair_shift_s2 = AXI_DATA_W'(pair_s2 >> {op_s2_q.off, 3'b000});
    aligned_s2    = (op_s2_q.off == '0) ? raw_s2 : pair_shift_s2;
    beat_err_s2   = !op_s2_q.flush && (ram_rd_uncorr_i || raw_bus_s2);
    err_bus_s2    = !ram_rd_uncorr_i;
    sticky_s2     = sticky_q[op_s2_q.stream];
  end

  always_comb begin
    meta_s2.nbytes  = op_s2_q.nb;
    meta_s2.last    = op_s2_q.last_out;
    meta_s2.poison  = sticky_s2 || beat_err_s2;
    meta_s2.bus_err = sticky_s2 ? sticky_bus_q[op_s2_q.stream] : (beat_err_s2 && err_bus_s2);
  end

  always_comb begin
    out_wr_s2 = '0;
    out_wr_s2[op_s2_q.stream] = op_s2_q.valid && op_s2_q.emit;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sticky_q     <= '0;
      sticky_bus_q <= '0;
    end else if (op_s2_q.valid) begin
      if (op_s2_q.last_out) begin
        sticky_q[op_s2_q.stream] <= 1'b0;
      end else if (beat_err_s2 && !sticky_s2) begin
        sticky_q[op_s2_q.stream]     <= 1'b1;
        sticky_bus_q[op_s2_q.stream] <= err_bus_s2;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (op_s2_q.valid && !op_s2_q.flush) begin
      carry_q[op_s2_q.stream] <= raw_s2;
    end
  end

endmodule
