// hce_inline_rd: hash reader of the inline unit: packets from the buffer to the read streams.
// Function : one read state per stream. A command names the packet of an inline job; the
//            stream reads the packet's words in order as they are written (a job may start
//            before TLAST), compacts the kept bytes of each word to the low end, and merges
//            them with the stream's carry into packed beats (bytes from byte 0, nbytes valid),
//            as the read DMA delivers them. The last beat is held until the packet's end is
//            known, so it always carries last; a remainder past one beat at TLAST leaves by an
//            extra end step. An uncorrectable word poisons every later beat of the stream; a
//            cancelled packet (too-long, flush) ends the stream with a poisoned last beat.
// Latency  : 4 cycles from issue to the stream's output FIFO (buffer read 2, compaction,
//            merge). Round robin among ready streams, one issue per granted buffer read.
// Handshake: cmd valid/ready (a stream takes a command when it is idle and drained); per
//            stream out valid/ready from a 4-entry FIFO; issues only against free entries.
module hce_inline_rd
  import hce_pkg::*;
  import hce_inline_pkg::*;
#(
    parameter int unsigned AXI_DATA_W = 128,
    parameter int unsigned AW = 11,
    parameter int unsigned PKTS = 16,
    parameter int unsigned NUM_STREAMS = 8,
    parameter int unsigned RD_TAG_W = 7,
    localparam int unsigned BB = AXI_DATA_W / 8,
    localparam int unsigned PW = $clog2(PKTS),
    localparam int unsigned SW = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1,
    localparam int unsigned WORD_DATA_W = AXI_DATA_W + BB + 2
) (
    input logic clk_i,  // aclk
    input logic rst_ni,  // aclk reset, active low
    // Commands
    input logic cmd_valid_i,  // command offered
    output logic cmd_ready_o,  // command taken
    input hce_inl_rd_cmd_t cmd_i,  // stream and packet
    input logic abort_i,  // engine-only reset
    // Packet table
    input logic [PKTS-1:0][AW:0] ent_start_i,
    input logic [PKTS-1:0][AW:0] ent_end_i,
    input logic [PKTS-1:0] ent_in_done_i,
    input logic [PKTS-1:0] ent_cancel_i,
    input logic [AW:0] wr_ptr_i,  // ingress write pointer
    output logic start_o,  // a stream took a packet
    output logic [PW-1:0] start_pkt_o,  // that packet
    output logic [STREAM_W-1:0] start_str_o,  // that stream
    output logic done_o,  // a stream left a packet
    output logic [PW-1:0] done_pkt_o,  // that packet
    output logic [NUM_STREAMS-1:0][AW:0] pos_o,  // next word per stream
    // Buffer read port
    output logic rd_req_o,  // read offered
    input logic rd_gnt_i,  // read taken
    output logic [AW-1:0] rd_addr_o,  // word address
    output logic [RD_TAG_W-1:0] rd_tag_o,  // returned with data
    input logic rd_valid_i,  // a hash read returns
    input logic [WORD_DATA_W-1:0] rd_data_i,  // corrected word
    input logic rd_uncorr_i,  // uncorrectable word
    // Read streams
    output logic [NUM_STREAMS-1:0] out_valid_o,  // beat offered
    input logic [NUM_STREAMS-1:0] out_ready_i,  // beat taken
    output hce_rd_meta_t [NUM_STREAMS-1:0] out_meta_o,  // nbytes, last, poison
    output logic [NUM_STREAMS-1:0][AXI_DATA_W-1:0] out_data_o  // bytes from byte 0
);

  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned NB_W = $clog2(BB + 1);

  if (NUM_STREAMS < 2 || NUM_STREAMS > (1 << STREAM_W)) begin : gen_err_ns
    $error("hce_inline_rd: NUM_STREAMS out of range");
  end
  if (RD_TAG_W < SW) begin : gen_err_tag
    $error("hce_inline_rd: RD_TAG_W must hold a stream index");
  end

  typedef enum logic [1:0] {
    OP_WORD   = 2'd0,  // buffer word
    OP_FIN    = 2'd1,  // remainder after TLAST: the last beat from the carry
    OP_CANCEL = 2'd2   // cancelled packet: a poisoned last beat
  } op_e;

  typedef struct packed {
    logic          valid;
    op_e           op;
    logic [SW-1:0] str;
  } pipe_t;

  typedef struct packed {
    hce_rd_meta_t          meta;
    logic [AXI_DATA_W-1:0] data;
  } beat_t;

  typedef enum logic [1:0] {
    RS_IDLE = 2'd0,
    RS_RUN  = 2'd1,  // issuing words
    RS_WAIT = 2'd2,  // every word or the end step issued: waiting for the end beat
    RS_DONE = 2'd3   // end beat emitted: waiting for the stream's pipeline to drain
  } rs_state_e;

  rs_state_e [ NUM_STREAMS-1:0]                 rs_q;
  rs_state_e [ NUM_STREAMS-1:0]                 rs_d;
  logic      [ NUM_STREAMS-1:0][        PW-1:0] pkt_q;
  logic      [ NUM_STREAMS-1:0][          AW:0] pos_q;
  logic      [ NUM_STREAMS-1:0][AXI_DATA_W-1:0] carry_q;
  logic      [ NUM_STREAMS-1:0][      NB_W-1:0] cnt_q;
  logic      [ NUM_STREAMS-1:0]                 sticky_q;  // a poisoned word was read
  logic      [ NUM_STREAMS-1:0]                 fin_q;  // the end step is due
  logic      [ NUM_STREAMS-1:0]                 cx_q;  // the cancel step was issued
  logic      [ NUM_STREAMS-1:0][     CNT_W-1:0] infl_q;  // ops issued, not yet merged
  logic      [ NUM_STREAMS-1:0][     CNT_W-1:0] fcnt;
  logic      [ NUM_STREAMS-1:0]                 fifo_ready;
  logic      [ NUM_STREAMS-1:0]                 credit;
  logic      [ NUM_STREAMS-1:0]                 word_ok;
  logic      [ NUM_STREAMS-1:0]                 elig;
  logic      [ NUM_STREAMS-1:0]                 gnt;
  logic      [ NUM_STREAMS-1:0]                 last_word;  // pos is the packet's end
  logic      [          SW-1:0]                 gnt_idx;
  logic                                         issue;
  op_e                                          iss_op;
  pipe_t                                        p1_q;
  pipe_t                                        p2_q;
  pipe_t                                        p3_q;
  logic      [  AXI_DATA_W-1:0]                 dense;
  logic      [        NB_W-1:0]                 nkeep;
  logic      [  AXI_DATA_W-1:0]                 dense_q;
  logic      [        NB_W-1:0]                 n_q;
  logic                                         wlast_q;
  logic                                         wpois_q;
  logic      [2*AXI_DATA_W-1:0]                 merged;
  logic      [          NB_W:0]                 total;
  logic                                         emit;
  beat_t                                        emit_beat;
  logic      [ NUM_STREAMS-1:0]                 fifo_push;
  logic      [ NUM_STREAMS-1:0]                 fifo_valid;
  logic                                         drain_q;
  logic                                         cmd_take;
  logic                                         s3_live;
  logic                                         s3_end;
  logic                                         s3_fin;

  // ---------------------------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned s = 0; s < NUM_STREAMS; s++) begin
      credit[s] = (32'(infl_q[s]) + 32'(fcnt[s])) < OUT_DEPTH;
      last_word[s] = ent_in_done_i[pkt_q[s]] && (pos_q[s] == ent_end_i[pkt_q[s]]);
      word_ok[s] = (pos_q[s] != wr_ptr_i) && !last_word[s];
      // A stream that issued its last word still takes the cancel step: a flush may close a
      // packet without a TLAST word.
      elig[s] = credit[s] && (((rs_q[s] == RS_RUN) &&
          (ent_cancel_i[pkt_q[s]] || fin_q[s] || word_ok[s])) ||
          ((rs_q[s] == RS_WAIT) && ent_cancel_i[pkt_q[s]] && !cx_q[s]));
    end
  end

  hce_rr_arb #(
      .N(NUM_STREAMS)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (elig),
      .accept_i (issue),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx)
  );

  assign rd_req_o = |elig;
  assign issue = rd_gnt_i && !drain_q;
  assign rd_addr_o = pos_q[gnt_idx][AW-1:0];
  assign rd_tag_o = RD_TAG_W'(gnt_idx);
  assign iss_op = ent_cancel_i[pkt_q[gnt_idx]] ? OP_CANCEL : (fin_q[gnt_idx] ? OP_FIN : OP_WORD);

  assign cmd_take = cmd_valid_i && cmd_ready_o;
  assign cmd_ready_o = (rs_q[SW'(cmd_i.stream)] == RS_IDLE) && !drain_q &&
      (32'(cmd_i.stream) < NUM_STREAMS);

  // ---------------------------------------------------------------------------------------------
  // Stage 2: compaction of the returned word (kept bytes to the low end, in order)
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    dense = '0;
    nkeep = '0;
    for (int unsigned b = 0; b < BB; b++) begin
      if (rd_data_i[AXI_DATA_W+b]) begin
        dense[8*nkeep+:8] = rd_data_i[8*b+:8];
        nkeep = nkeep + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 3: merge with the stream's carry
  // ---------------------------------------------------------------------------------------------
  assign s3_live = p3_q.valid && (rs_q[p3_q.str] != RS_DONE) && (rs_q[p3_q.str] != RS_IDLE);
  assign total   = (NB_W + 1)'(cnt_q[p3_q.str]) + (NB_W + 1)'((p3_q.op == OP_WORD) ? n_q : '0);

  always_comb begin
    merged = (2 * AXI_DATA_W)'(carry_q[p3_q.str]) |
        ((2 * AXI_DATA_W)'(dense_q) << {cnt_q[p3_q.str], 3'b000});
    emit = 1'b0;
    s3_end = 1'b0;
    s3_fin = 1'b0;
    emit_beat.data = merged[AXI_DATA_W-1:0];
    emit_beat.meta.nbytes = 5'(BB);
    emit_beat.meta.last = 1'b0;
    emit_beat.meta.poison = sticky_q[p3_q.str] || ((p3_q.op == OP_WORD) && wpois_q);
    emit_beat.meta.bus_err = 1'b0;
    if (s3_live) begin
      case (p3_q.op)
        OP_WORD: begin
          if (total > (NB_W + 1)'(BB)) begin
            emit   = 1'b1;
            s3_fin = wlast_q;
          end else if (wlast_q) begin
            emit = 1'b1;
            s3_end = 1'b1;
            emit_beat.meta.last = 1'b1;
            // A packet without hashed bytes never gets a read command; if one comes, its
            // single beat is poisoned.
            emit_beat.meta.nbytes = (total == '0) ? 5'd1 : 5'(total);
            emit_beat.meta.poison = emit_beat.meta.poison || (total == '0);
          end
        end
        OP_FIN: begin
          emit = 1'b1;
          s3_end = 1'b1;
          emit_beat.meta.last = 1'b1;
          emit_beat.meta.nbytes = 5'(cnt_q[p3_q.str]);
        end
        default: begin
          emit = 1'b1;
          s3_end = 1'b1;
          emit_beat.meta.last = 1'b1;
          emit_beat.meta.poison = 1'b1;
          emit_beat.meta.nbytes = (cnt_q[p3_q.str] == '0) ? 5'd1 : 5'(cnt_q[p3_q.str]);
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stream states
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned s = 0; s < NUM_STREAMS; s++) begin
      rs_d[s] = rs_q[s];
      case (rs_q[s])
        RS_IDLE: if (cmd_take && (SW'(cmd_i.stream) == SW'(s))) rs_d[s] = RS_RUN;
        RS_RUN: begin
          // The end step or the cancel ends the issue; so does the packet's last word.
          if (issue && gnt[s] && (iss_op != OP_WORD || (ent_in_done_i[pkt_q[s]] &&
              (pos_q[s] + 1'b1 == ent_end_i[pkt_q[s]])))) begin
            rs_d[s] = RS_WAIT;
          end
        end
        RS_WAIT: ;  // the cancel step from here keeps the state
        default: if (infl_q[s] == '0) rs_d[s] = RS_IDLE;
      endcase
      // A word with TLAST whose remainder needs the end step sends the stream back to issue it.
      if (s3_live && (p3_q.str == SW'(s)) && s3_fin) begin
        rs_d[s] = RS_RUN;
      end
      if (s3_live && (p3_q.str == SW'(s)) && s3_end) begin
        rs_d[s] = RS_DONE;
      end
      if (abort_i) begin
        rs_d[s] = RS_DONE;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rs_q     <= '{default: RS_IDLE};
      infl_q   <= '0;
      fin_q    <= '0;
      cx_q     <= '0;
      sticky_q <= '0;
      cnt_q    <= '0;
      p1_q     <= '0;
      p2_q     <= '0;
      p3_q     <= '0;
      drain_q  <= 1'b0;
    end else begin
      rs_q       <= rs_d;
      p1_q.valid <= issue;
      p1_q.op    <= iss_op;
      p1_q.str   <= gnt_idx;
      p2_q       <= p1_q;
      p3_q       <= abort_i ? '0 : p2_q;
      if (abort_i) begin
        p1_q.valid <= 1'b0;
        p2_q.valid <= 1'b0;
      end
      for (int unsigned s = 0; s < NUM_STREAMS; s++) begin
        infl_q[s] <= infl_q[s] + CNT_W'(issue && gnt[s]) -
            CNT_W'(p3_q.valid && (p3_q.str == SW'(s)));
        if (cmd_take && (SW'(cmd_i.stream) == SW'(s))) begin
          fin_q[s]    <= 1'b0;
          cx_q[s]     <= 1'b0;
          sticky_q[s] <= 1'b0;
          cnt_q[s]    <= '0;
        end
        if (issue && gnt[s] && (iss_op == OP_CANCEL)) begin
          cx_q[s] <= 1'b1;
        end
        if (p3_q.valid && (p3_q.str == SW'(s)) && (p3_q.op == OP_WORD) && wpois_q) begin
          sticky_q[s] <= 1'b1;
        end
        if (s3_live && (p3_q.str == SW'(s))) begin
          if (s3_fin) begin
            fin_q[s] <= 1'b1;
          end
          if (p3_q.op == OP_WORD) begin
            cnt_q[s] <= emit ? NB_W'(total - (NB_W + 1)'(BB)) : NB_W'(total);
          end
        end
      end
      if (abort_i) begin
        infl_q  <= '0;
        drain_q <= 1'b1;
      end else if (drain_q && !(|fifo_valid)) begin
        drain_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < NUM_STREAMS; s++) begin
      if (cmd_take && (SW'(cmd_i.stream) == SW'(s))) begin
        pkt_q[s]   <= PW'(cmd_i.pkt);
        pos_q[s]   <= ent_start_i[PW'(cmd_i.pkt)];
        carry_q[s] <= '0;  // the merge relies on zero bytes above the carry count
      end else if (issue && gnt[s] && (iss_op == OP_WORD)) begin
        pos_q[s] <= pos_q[s] + 1'b1;
      end
      if (s3_live && (p3_q.str == SW'(s)) && (p3_q.op == OP_WORD) &&
          !(cmd_take && (SW'(cmd_i.stream) == SW'(s)))) begin
        carry_q[s] <= emit ? merged[2*AXI_DATA_W-1:AXI_DATA_W] : merged[AXI_DATA_W-1:0];
      end
    end
    if (rd_valid_i) begin
      dense_q <= dense;
      n_q     <= nkeep;
      wlast_q <= rd_data_i[AXI_DATA_W+BB];
      wpois_q <= rd_uncorr_i;
    end
  end

  assign start_o = cmd_take;
  assign start_pkt_o = PW'(cmd_i.pkt);
  assign start_str_o = cmd_i.stream;
  assign done_o = s3_live && s3_end;
  assign done_pkt_o = pkt_q[p3_q.str];
  assign pos_o = pos_q;

  // ---------------------------------------------------------------------------------------------
  // Per-stream output FIFOs
  // ---------------------------------------------------------------------------------------------
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : gen_out
    beat_t fifo_out;
    assign fifo_push[s] = emit && (p3_q.str == SW'(s));
    hce_sync_fifo #(
        .WIDTH($bits(beat_t)),
        .DEPTH(OUT_DEPTH)
    ) u_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (fifo_push[s]),
        .in_ready_o (fifo_ready[s]),
        .in_data_i  (emit_beat),
        .out_valid_o(fifo_valid[s]),
        .out_ready_i(out_ready_i[s] || drain_q),
        .out_data_o (fifo_out),
        .count_o    (fcnt[s])
    );
    assign out_valid_o[s] = fifo_valid[s] && !drain_q;
    assign out_meta_o[s]  = fifo_out.meta;
    assign out_data_o[s]  = fifo_out.data;
  end

endmodule
