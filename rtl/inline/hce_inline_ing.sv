// hce_inline_ing: ingress of the inline unit: stream port, profile lookup, buffer writes.
// Function : s_axis into a skid buffer; at a packet's first beat the TID's profile is looked up
//            (registered per-profile facts: known, digest words, block bytes), the packet is
//            classified (hashed, STREAM_TID, or ABORTED while the engine is in reset or the
//            bound queue is halted) and allocated in the packet table with its digest-slot
//            reservation. Every beat is written to the buffer as it came (one word per aclk)
//            and its kept bytes are counted; the packet turns too-long past its maximum, or,
//            APPEND and head of the table, when it needs a word that is not free. At TLAST the
//            write pointer skips the digest slot. During a flush the packet being received is
//            closed and the rest of it, through TLAST, is discarded; no new packet starts.
// Latency  : a beat is written one cycle after its transfer on s_axis at the earliest.
// Handshake: s_axis valid/ready (tready from flops); the buffer write waits for ing_gnt_i and
//            for a free word.
module hce_inline_ing
  import hce_pkg::*;
  import hce_inline_pkg::*;
#(
    parameter int unsigned AXI_DATA_W = 128,
    parameter int unsigned DEPTH = 2048,
    parameter int unsigned NUM_QUEUES = 8,
    parameter int unsigned DGN_W = 6,
    parameter bit RECORD_HASH = 1,  // 0: RECORD packets pass unhashed (ABORTED)
    localparam int unsigned BB = AXI_DATA_W / 8,
    localparam int unsigned AW = $clog2(DEPTH),
    localparam int unsigned WORD_DATA_W = AXI_DATA_W + BB + 2
) (
    input  logic                             clk_i,            // aclk
    input  logic                             rst_ni,           // aclk reset, active low
    // Subordinate stream
    input  logic                             s_axis_tvalid_i,  // beat valid
    output logic                             s_axis_tready_o,  // beat taken
    input  logic          [  AXI_DATA_W-1:0] s_axis_tdata_i,   // data
    input  logic          [          BB-1:0] s_axis_tkeep_i,   // kept bytes
    input  logic                             s_axis_tlast_i,   // last beat
    input  logic          [   INL_TID_W-1:0] s_axis_tid_i,     // profile
    // Control
    input  hce_inl_prof_t [INL_PROFILES-1:0] prof_i,           // stream profiles
    input  logic                             enable_i,         // stream input enabled
    input  logic                             init_done_i,      // buffer initialized
    input  logic                             eng_busy_i,       // engine held in reset
    input  logic          [  NUM_QUEUES-1:0] q_halted_i,       // bound queue halted
    input  logic                             flush_busy_i,     // flush in progress
    // Packet table
    output logic                             alloc_o,          // first beat written
    output hce_inl_snap_t                    snap_o,           // its snapshot
    output logic          [   INL_TID_W-1:0] tid_o,            // its TID
    output logic                             no_hash_o,        // passes unhashed
    output hce_status_e                      status_o,         // status at allocation
    output logic          [       DGN_W-1:0] dg_n_o,           // digest-slot words
    output logic                             blk_o,            // first block is in
    output logic                             tl_o,             // turns too-long
    output logic                             last_o,           // TLAST (or flush close)
    output logic          [            AW:0] end_o,            // one past the data
    output logic          [       LEN_W-1:0] bytes_o,          // hashed bytes
    output logic          [       LEN_W-1:0] max_len_o,        // profile maximum
    input  logic                             full_i,           // table full
    input  logic                             is_head_i,        // own entry is head
    input  logic          [            AW:0] free_ptr_i,       // oldest live word
    // Buffer write
    output logic                             wr_o,             // write offered
    input  logic                             gnt_i,            // write taken
    output logic          [          AW-1:0] wr_addr_o,        // word address
    output logic          [ WORD_DATA_W-1:0] wr_data_o,        // word
    output logic          [            AW:0] wr_ptr_o,         // write pointer
    // Counters
    output logic                             cnt_tid_err_o,    // pulse: STREAM_TID
    output logic                             cnt_tl_o          // pulse: too-long
);

  localparam int unsigned SKID_W = INL_TID_W + 1 + BB + AXI_DATA_W;
  localparam int unsigned BB_LOG2 = $clog2(BB);
  localparam logic [AW:0] DEPTH_W = (AW + 1)'(DEPTH);
  localparam int unsigned NB_W = $clog2(BB + 1);

  if (AXI_DATA_W != 64 && AXI_DATA_W != 128) begin : gen_err_w
    $error("hce_inline_ing: AXI_DATA_W must be 64 or 128");
  end
  if (NUM_QUEUES < 1 || NUM_QUEUES > MAX_QUEUES) begin : gen_err_q
    $error("hce_inline_ing: NUM_QUEUES out of range");
  end

  typedef struct packed {
    logic [INL_TID_W-1:0]  tid;
    logic                  last;
    logic [BB-1:0]         keep;
    logic [AXI_DATA_W-1:0] data;
  } beat_t;

  // Registered per-profile facts (profiles are quasi-static CSRs).
  logic          [INL_PROFILES-1:0]            pf_ok_q;
  logic          [INL_PROFILES-1:0][DGN_W-1:0] pf_dg_n_q;
  logic          [INL_PROFILES-1:0][      7:0] pf_blk_q;

  beat_t                                       in_beat;
  beat_t                                       bt;
  logic                                        bt_valid;
  logic                                        bt_take;
  logic                                        skid_ready;
  logic                                        gate_q;
  logic                                        gate_d;
  logic                                        skid_in_valid;
  logic                                        in_pkt_q;
  logic                                        in_pkt_d;
  logic                                        discard_q;
  logic                                        discard_d;
  logic                                        hashed_q;
  logic                                        tl_q;
  logic                                        blk_done_q;
  hce_inl_mode_e                               mode_q;
  logic          [       LEN_W-1:0]            room_q;  // bytes the packet may still hash
  logic          [       LEN_W-1:0]            bytes_q;
  logic          [       LEN_W-1:0]            max_len_q;
  logic          [             7:0]            blk_rem_q;  // bytes to its first block
  logic          [       DGN_W-1:0]            resv_q;  // its digest-slot reservation
  logic          [            AW:0]            wr_ptr_q;
  logic          [            AW:0]            wr_ptr_d;
  logic          [            AW:0]            used;
  logic          [            AW:0]            free_words;
  logic          [        NB_W-1:0]            nkeep;
  hce_inl_prof_t                               pf;
  logic                                        pf_hashed;
  logic                                        first;
  logic                                        close;
  logic                                        space1;
  logic                                        space_first;
  logic                                        do_write;
  logic                                        self_full;
  logic                                        tl_len;
  logic                                        tl_now;
  logic          [       DGN_W-1:0]            first_dg_n;

  // ---------------------------------------------------------------------------------------------
  // Stream input
  // ---------------------------------------------------------------------------------------------
  assign in_beat.tid  = s_axis_tid_i;
  assign in_beat.last = s_axis_tlast_i;
  assign in_beat.keep = s_axis_tkeep_i;
  assign in_beat.data = s_axis_tdata_i;

  hce_skid_buf #(
      .WIDTH(SKID_W)
  ) u_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (skid_in_valid),
      .in_ready_o (skid_ready),
      .in_data_i  (in_beat),
      .out_valid_o(bt_valid),
      .out_ready_i(bt_take),
      .out_data_o (bt)
  );

  // The enable stops only beats not yet offered: a beat offered to the skid buffer while it is
  // full stays offered until it is taken, so the gate closes once no beat waits.
  assign skid_in_valid = s_axis_tvalid_i && gate_q;
  assign gate_d = (enable_i && init_done_i) || (skid_in_valid && !skid_ready);
  assign s_axis_tready_o = skid_ready && gate_q;

  // ---------------------------------------------------------------------------------------------
  // Profile facts, one cycle behind the CSRs
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_ok_q   <= '0;
      pf_dg_n_q <= '0;
      pf_blk_q  <= '0;
      gate_q    <= 1'b0;
    end else begin
      for (int unsigned p = 0; p < INL_PROFILES; p++) begin
        pf_ok_q[p] <= prof_i[p].enable && inl_prof_known(
            prof_i[p].op, prof_i[p].alg, prof_i[p].mode, prof_i[p].out_len
        );
        pf_blk_q[p] <= alg_block_bytes(hce_alg_e'(prof_i[p].alg));
        pf_dg_n_q[p] <= (prof_i[p].mode == INL_APPEND) ? DGN_W'((inl_out_len(
            prof_i[p].alg, prof_i[p].out_len
        ) + INL_OUT_LEN_W'(BB - 1)) >> BB_LOG2) : '0;
      end
      gate_q <= gate_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Classification of a first beat
  // ---------------------------------------------------------------------------------------------
  assign pf = prof_i[bt.tid];
  assign pf_hashed = pf_ok_q[bt.tid] && !eng_busy_i && !q_halted_i[pf.queue] &&
      (RECORD_HASH || (pf.mode == INL_APPEND));
  assign first_dg_n = pf_hashed ? pf_dg_n_q[bt.tid] : '0;

  assign snap_o.mode = pf.mode;
  assign snap_o.op = pf.op;
  assign snap_o.alg = hce_alg_e'(pf.alg);
  assign snap_o.queue = pf.queue;
  assign snap_o.key_slot = pf.key_slot;
  assign snap_o.weight = (pf.weight == 8'd0) ? 8'd1 : pf.weight;
  assign snap_o.out_len = inl_out_len(pf.alg, pf.out_len);
  assign tid_o = bt.tid;
  assign no_hash_o = !pf_hashed;
  // While the engine is held in reset every packet passes ABORTED, whatever its profile (the
  // profile registers are in reset then).
  assign status_o = eng_busy_i ? ST_ABORTED :
      (pf_ok_q[bt.tid] ? (pf_hashed ? ST_OK : ST_ABORTED) : ST_STREAM_TID);
  assign dg_n_o = first_dg_n;

  // ---------------------------------------------------------------------------------------------
  // Space, too-long and the write
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    nkeep = '0;
    for (int unsigned b = 0; b < BB; b++) begin
      nkeep = nkeep + NB_W'(bt.keep[b]);
    end
  end

  assign used = wr_ptr_q - free_ptr_i + (AW + 1)'(resv_q);
  assign free_words = DEPTH_W - used;
  assign space1 = (free_words != '0);
  assign space_first = (free_words > (AW + 1)'(first_dg_n));

  assign first = bt_valid && !in_pkt_q && !discard_q && !flush_busy_i && !full_i;
  // A flush closes the packet being received before any further beat of it is taken.
  assign close = in_pkt_q && flush_busy_i;
  // An APPEND packet that alone fills the buffer would wait for itself: it turns too-long.
  assign self_full = bt_valid && in_pkt_q && !close && !space1 && hashed_q && !tl_q &&
      (mode_q == INL_APPEND) && is_head_i;
  // Past the maximum: the beat's kept bytes exceed the bytes it may still hash.
  assign tl_len = (room_q[LEN_W-1:NB_W] == '0) && (nkeep > room_q[NB_W-1:0]);

  assign wr_o = (first && space_first) || (bt_valid && in_pkt_q && !close && space1);
  assign do_write = wr_o && gnt_i;
  assign bt_take = do_write || (bt_valid && discard_q);
  assign tl_now = do_write && (first ? pf_hashed : (hashed_q && !tl_q)) &&
      (first ? (nkeep > pf.max_len[NB_W-1:0] && pf.max_len[LEN_W-1:NB_W] == '0) : tl_len);

  assign alloc_o = do_write && !in_pkt_q;
  assign tl_o = tl_now || self_full;
  assign blk_o = do_write && (first ? pf_hashed : (hashed_q && !blk_done_q)) &&
      (first ? (NB_W'(nkeep) >= NB_W'(pf_blk_q[bt.tid]) && pf_blk_q[bt.tid] <= 8'(BB)) :
       ((blk_rem_q[7:NB_W] == '0) && (nkeep >= blk_rem_q[NB_W-1:0])));
  assign last_o = (do_write && bt.last) || close;
  assign end_o = close ? wr_ptr_q : (wr_ptr_q + 1'b1);
  assign bytes_o = (first ? '0 : bytes_q) + LEN_W'(nkeep);
  assign max_len_o = max_len_q;

  assign wr_addr_o = wr_ptr_q[AW-1:0];
  assign wr_data_o = {1'b0, bt.last, bt.keep, bt.data};
  assign wr_ptr_o = wr_ptr_q;

  // The digest slot is skipped at TLAST unless the packet turned too-long (no slot then).
  always_comb begin
    wr_ptr_d = wr_ptr_q;
    if (close) begin
      wr_ptr_d = wr_ptr_q + ((tl_q || self_full) ? '0 : (AW + 1)'(resv_q));
    end else if (do_write) begin
      wr_ptr_d = wr_ptr_q + 1'b1;
      if (bt.last && !tl_now && !(in_pkt_q && tl_q)) begin
        wr_ptr_d = wr_ptr_d + (AW + 1)'(first ? first_dg_n : resv_q);
      end
    end
  end

  assign in_pkt_d = close ? 1'b0 : (do_write ? !bt.last : in_pkt_q);
  assign discard_d = (close && !(bt_valid && bt.last && discard_q)) ? 1'b1 :
      ((bt_valid && discard_q && bt.last) ? 1'b0 : discard_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_pkt_q   <= 1'b0;
      discard_q  <= 1'b0;
      wr_ptr_q   <= '0;
      hashed_q   <= 1'b0;
      tl_q       <= 1'b0;
      blk_done_q <= 1'b0;
      resv_q     <= '0;
    end else begin
      in_pkt_q  <= in_pkt_d;
      discard_q <= discard_d;
      wr_ptr_q  <= wr_ptr_d;
      if (alloc_o) begin
        hashed_q   <= pf_hashed;
        tl_q       <= tl_now;
        blk_done_q <= blk_o;
        resv_q     <= (bt.last || tl_now) ? '0 : first_dg_n;
      end else begin
        if (tl_o) begin
          tl_q   <= 1'b1;
          resv_q <= '0;
        end
        if (blk_o) begin
          blk_done_q <= 1'b1;
        end
        if (last_o) begin
          resv_q <= '0;
        end
      end
    end
  end

  // Packet counters: datapath registers with enables.
  always_ff @(posedge clk_i) begin
    if (alloc_o) begin
      mode_q    <= pf.mode;
      max_len_q <= pf.max_len;
    end
    if (do_write) begin
      bytes_q   <= bytes_o;
      room_q    <= first ? (pf.max_len - LEN_W'(nkeep)) : (room_q - LEN_W'(nkeep));
      blk_rem_q <= first ? (pf_blk_q[bt.tid] - 8'(nkeep)) : (blk_rem_q - 8'(nkeep));
    end
  end

  assign cnt_tid_err_o = alloc_o && (status_o == ST_STREAM_TID);
  assign cnt_tl_o = tl_o;

endmodule
