// hce_inline_ing: ingress of the inline unit: stream port, classification, buffer writes.
// Function : a packet is classified in the cycle the port takes its first beat: the TID's
//            registered per-profile facts (known; to be hashed: known, bound queue not halted,
//            a mode the build hashes; digest words; block bytes), its profile fields and the
//            engine reset state give hashed, STREAM_TID or ABORTED (engine in reset, bound queue
//            halted). The class travels with the beat through the input skid buffer; at its
//            output the packet is allocated in the packet table with that class and its
//            digest-slot reservation. Every beat is written to the buffer as it came (one word
//            per aclk) and its kept bytes are counted; the packet turns too-long past its
//            maximum, or, APPEND and head of the table, when it needs a word that is not free.
//            At TLAST the write pointer skips the digest slot. During a flush the packet being
//            received is closed and the rest of it, through TLAST, is discarded; no new packet
//            starts.
// Latency  : a beat is written one cycle after its transfer on s_axis at the earliest.
// Handshake: s_axis valid/ready; tready is skid-buffer room and the gate (INL_CTRL.enable with
//            the buffer initialized, one cycle later), both flops; the skid buffer's input valid
//            is the port transfer. The buffer write waits for ing_gnt_i and for a free word.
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

  localparam int unsigned BB_LOG2 = $clog2(BB);
  localparam logic [AW:0] DEPTH_W = (AW + 1)'(DEPTH);
  localparam int unsigned NB_W = $clog2(BB + 1);

  if (AXI_DATA_W != 64 && AXI_DATA_W != 128) begin : gen_err_w
    $error("hce_inline_ing: AXI_DATA_W must be 64 or 128");
  end
  if (NUM_QUEUES < 1 || NUM_QUEUES > MAX_QUEUES) begin : gen_err_q
    $error("hce_inline_ing: NUM_QUEUES out of range");
  end

  // Class of a packet, formed when the port takes its first beat (meaningful only on a
  // first beat): the status, the profile fields the packet keeps and the registered facts.
  typedef struct packed {
    logic                     hashed;    // to be hashed (status OK)
    logic                     tid_err;   // STREAM_TID (else, not hashed: ABORTED)
    hce_inl_mode_e            mode;
    hce_inl_op_e              op;
    logic [3:0]               alg;
    logic [QID_W-1:0]         queue;
    logic [KEY_ID_W-1:0]      key_slot;
    logic [7:0]               weight;
    logic [INL_OUT_LEN_W-1:0] out_len;   // profile field, 0: the algorithm's default
    logic [LEN_W-1:0]         max_len;
    logic [DGN_W-1:0]         dg_n;      // digest-slot words of the profile
    logic [7:0]               blk;       // block bytes of the algorithm
  } cls_t;

  typedef struct packed {
    cls_t                  cls;
    logic [INL_TID_W-1:0]  tid;
    logic                  last;
    logic [BB-1:0]         keep;
    logic [AXI_DATA_W-1:0] data;
  } beat_t;

  localparam int unsigned SKID_W = $bits(beat_t);

  // Registered per-profile facts (profiles are quasi-static CSRs).
  logic          [INL_PROFILES-1:0]            pf_ok_d;
  logic          [INL_PROFILES-1:0]            pf_ok_q;
  logic          [INL_PROFILES-1:0]            pf_hash_d;
  logic          [INL_PROFILES-1:0]            pf_hash_q;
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
  // The class is formed from the state of the cycle the port takes the beat, so a packet the
  // port took before an engine reset keeps its profile, and one taken from the reset request on
  // is ABORTED. Short port-to-flop path: one 16-way select of flops and profile fields, one gate
  // with eng_busy_i (from flops), then the skid buffer's data mux.
  assign pf                   = prof_i[s_axis_tid_i];
  assign in_beat.cls.hashed   = pf_hash_q[s_axis_tid_i] && !eng_busy_i;
  assign in_beat.cls.tid_err  = !pf_ok_q[s_axis_tid_i] && !eng_busy_i;
  assign in_beat.cls.mode     = pf.mode;
  assign in_beat.cls.op       = pf.op;
  assign in_beat.cls.alg      = pf.alg;
  assign in_beat.cls.queue    = pf.queue;
  assign in_beat.cls.key_slot = pf.key_slot;
  assign in_beat.cls.weight   = pf.weight;
  assign in_beat.cls.out_len  = pf.out_len;
  assign in_beat.cls.max_len  = pf.max_len;
  assign in_beat.cls.dg_n     = pf_dg_n_q[s_axis_tid_i];
  assign in_beat.cls.blk      = pf_blk_q[s_axis_tid_i];
  assign in_beat.tid          = s_axis_tid_i;
  assign in_beat.last         = s_axis_tlast_i;
  assign in_beat.keep         = s_axis_tkeep_i;
  assign in_beat.data         = s_axis_tdata_i;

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

  // The skid buffer's input is offered only in a transfer cycle, so lowering s_axis_tready
  // (AXI4-Stream lets the subordinate do so at any time) never withdraws an offer: a beat held
  // back on the port while the enable is low stays on the port.
  assign gate_d = enable_i && init_done_i;
  assign s_axis_tready_o = skid_ready && gate_q;
  assign skid_in_valid = s_axis_tvalid_i && s_axis_tready_o;

  // ---------------------------------------------------------------------------------------------
  // Profile facts, one cycle behind the CSRs and the queues' halted flags
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned p = 0; p < INL_PROFILES; p++) begin
      pf_ok_d[p] = prof_i[p].enable &&
          inl_prof_known(prof_i[p].op, prof_i[p].alg, prof_i[p].mode, prof_i[p].out_len);
      pf_hash_d[p] = pf_ok_d[p] && !q_halted_i[prof_i[p].queue] &&
          (RECORD_HASH || (prof_i[p].mode == INL_APPEND));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_ok_q   <= '0;
      pf_hash_q <= '0;
      pf_dg_n_q <= '0;
      pf_blk_q  <= '0;
      gate_q    <= 1'b0;
    end else begin
      pf_ok_q   <= pf_ok_d;
      pf_hash_q <= pf_hash_d;
      for (int unsigned p = 0; p < INL_PROFILES; p++) begin
        pf_blk_q[p] <= alg_block_bytes(hce_alg_e'(prof_i[p].alg));
        pf_dg_n_q[p] <= (prof_i[p].mode == INL_APPEND) ? DGN_W'((inl_out_len(
            prof_i[p].alg, prof_i[p].out_len
        ) + INL_OUT_LEN_W'(BB - 1)) >> BB_LOG2) : '0;
      end
      gate_q <= gate_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // A first beat's class (formed at the port)
  // ---------------------------------------------------------------------------------------------
  assign first_dg_n = bt.cls.hashed ? bt.cls.dg_n : '0;

  assign snap_o.mode = bt.cls.mode;
  assign snap_o.op = bt.cls.op;
  assign snap_o.alg = hce_alg_e'(bt.cls.alg);
  assign snap_o.queue = bt.cls.queue;
  assign snap_o.key_slot = bt.cls.key_slot;
  assign snap_o.weight = (bt.cls.weight == 8'd0) ? 8'd1 : bt.cls.weight;
  assign snap_o.out_len = inl_out_len(bt.cls.alg, bt.cls.out_len);
  assign tid_o = bt.tid;
  assign no_hash_o = !bt.cls.hashed;
  assign status_o = bt.cls.tid_err ? ST_STREAM_TID : (bt.cls.hashed ? ST_OK : ST_ABORTED);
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
  assign tl_now = do_write && (first ? bt.cls.hashed : (hashed_q && !tl_q)) &&
      (first ? (nkeep > bt.cls.max_len[NB_W-1:0] && bt.cls.max_len[LEN_W-1:NB_W] == '0) :
       tl_len);

  assign alloc_o = do_write && !in_pkt_q;
  assign tl_o = tl_now || self_full;
  assign blk_o = do_write && (first ? bt.cls.hashed : (hashed_q && !blk_done_q)) &&
      (first ? (NB_W'(nkeep) >= NB_W'(bt.cls.blk) && bt.cls.blk <= 8'(BB)) :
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
        hashed_q   <= bt.cls.hashed;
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
      mode_q    <= bt.cls.mode;
      max_len_q <= bt.cls.max_len;
    end
    if (do_write) begin
      bytes_q   <= bytes_o;
      room_q    <= first ? (bt.cls.max_len - LEN_W'(nkeep)) : (room_q - LEN_W'(nkeep));
      blk_rem_q <= first ? (bt.cls.blk - 8'(nkeep)) : (blk_rem_q - 8'(nkeep));
    end
  end

  assign cnt_tid_err_o = alloc_o && bt.cls.tid_err;
  assign cnt_tl_o = tl_o;

endmodule
