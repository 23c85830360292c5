// hce_inline_ptab: packet table, free-space accounting and job offer of the inline unit.
// Function : PKTS entries in arrival order (head = oldest, tail = next free). The ingress
//            allocates and updates the entry of the packet it writes; the hash reader, the
//            digest writer and the egress report their progress. The head packet's words are
//            released up to the smaller of its egress and hash positions; the entry retires
//            once it has left, its hash has read it, and its job (if taken) has ended. The job
//            offer walks the entries in arrival order and offers a packet once its first block
//            is in: with its exact length after TLAST, or open before TLAST when every older
//            hash has ended. Flush and the engine abort end the table's hashes.
// Latency  : an update is visible in the entry outputs in the next cycle; free_ptr_o moves one
//            cycle after the progress it follows; the offer register loads one cycle after its
//            packet qualifies.
// Handshake: job_valid_o/job_ready_i, payload from flops and stable while offered. Error
//            records (err_valid_o) are pulses without ready; the RAS log never stalls them.
module hce_inline_ptab
  import hce_pkg::*;
  import hce_inline_pkg::*;
#(
    parameter int unsigned PKTS = 16,
    parameter int unsigned AW = 11,  // buffer word-address width
    parameter int unsigned NUM_STREAMS = 8,
    parameter int unsigned DGN_W = 6,  // digest-slot word count width
    parameter bit OPEN_JOBS = 1,  // 0: a packet is offered only once its TLAST is in
    localparam int unsigned PW = $clog2(PKTS)
) (
    input logic clk_i,  // aclk
    input logic rst_ni,  // aclk reset, active low
    // Ingress updates of the packet being written
    input logic ing_alloc_i,  // first beat: allocate tail
    input logic [INL_TID_W-1:0] ing_tid_i,  // with alloc: TID
    input hce_inl_snap_t ing_snap_i,  // with alloc: profile snapshot
    input logic ing_no_hash_i,  // with alloc: pass unhashed
    input hce_status_e ing_status_i,  // with alloc: its status
    input logic [DGN_W-1:0] ing_dg_n_i,  // with alloc: digest words
    input logic ing_blk_i,  // first block is in
    input logic ing_tl_i,  // the packet turns too-long
    input logic ing_last_i,  // TLAST written
    input logic [AW:0] ing_end_i,  // with last: one past the data
    input logic [LEN_W-1:0] ing_bytes_i,  // with last: hashed bytes
    input logic [LEN_W-1:0] ing_max_len_i,  // max length of its profile
    input logic [AW:0] wr_ptr_i,  // ingress write pointer
    output logic full_o,  // no free entry
    output logic cur_is_head_o,  // ingress entry is head
    // Hash reader progress
    input logic hrd_start_i,  // a stream takes a packet
    input logic [PW-1:0] hrd_start_pkt_i,  // its packet
    input logic [STREAM_W-1:0] hrd_start_str_i,  // its stream
    input logic hrd_done_i,  // a stream left a packet
    input logic [PW-1:0] hrd_done_pkt_i,  // that packet
    input logic [NUM_STREAMS-1:0][AW:0] hrd_pos_i,  // next word of each stream
    // Digest writer: the job's STATUS word
    input logic hend_i,  // the hash of a packet ended
    input logic [PW-1:0] hend_pkt_i,  // its packet
    input hce_status_e hend_status_i,  // its status
    // Egress progress
    input logic egr_adv_i,  // egress moved to the next
    output logic egr_avail_o,  // an entry not yet served
    input logic egr_on_i,  // egress inside egr_idx_i
    input logic [PW-1:0] egr_idx_i,  // packet the egress serves
    input logic [AW:0] egr_ptr_i,  // its next word
    input logic [PKTS-1:0] egr_done_i,  // these packets have left
    input logic egr_poison_i,  // a word left poisoned
    input logic [PW-1:0] egr_pkt_i,  // packet of the poison
    // Control
    input logic flush_i,  // pulse: start a flush
    output logic flush_busy_o,  // flush not yet done
    input logic eng_abort_i,  // pulse: engine-only reset
    input logic eng_cut_i,  // the aclk-domain units are in reset
    // Entry state, read by the egress, reader and digest writer
    output logic [PKTS-1:0] ent_vld_o,
    output logic [PKTS-1:0][INL_TID_W-1:0] ent_tid_o,
    output logic [PKTS-1:0][AW:0] ent_start_o,
    output logic [PKTS-1:0][AW:0] ent_end_o,
    output logic [PKTS-1:0][DGN_W-1:0] ent_dg_n_o,
    output logic [PKTS-1:0] ent_in_done_o,
    output logic [PKTS-1:0] ent_cut_o,  // leaves cut-through
    output logic [PKTS-1:0] ent_cancel_o,  // hash cancelled
    output logic [PKTS-1:0] ent_flushed_o,
    output logic [PKTS-1:0] ent_hash_end_o,
    output logic [PKTS-1:0] ent_egr_done_o,
    output hce_status_e [PKTS-1:0] ent_status_o,
    // Free space
    output logic [AW:0] free_ptr_o,  // oldest unreleased word
    // Job offer
    output logic job_valid_o,  // job offered
    input logic job_ready_i,  // job taken
    output hce_inl_job_t job_o,  // offered job
    // Error-log records and counters
    output logic err_valid_o,  // pulse: a record
    output hce_inl_err_t err_o,  // the record
    output logic [7:0] pkt_cnt_o  // entries in use
);

  if (PKTS < 4 || PKTS > 32 || (PKTS & (PKTS - 1)) != 0) begin : gen_err_pkts
    $error("hce_inline_ptab: PKTS must be a power of 2 in 4..32");
  end

  // Entry flags with their next values.
  logic          [PKTS-1:0]                vld_q;
  logic          [PKTS-1:0]                vld_d;
  hce_inl_snap_t [PKTS-1:0]                snap_q;
  logic          [PKTS-1:0][INL_TID_W-1:0] tid_q;
  logic          [PKTS-1:0][         AW:0] start_q;
  logic          [PKTS-1:0][         AW:0] end_q;
  logic          [PKTS-1:0][    DGN_W-1:0] dg_n_q;
  logic          [PKTS-1:0][    LEN_W-1:0] bytes_q;
  logic          [PKTS-1:0][         15:0] index_q;
  hce_status_e   [PKTS-1:0]                st_q;
  hce_status_e   [PKTS-1:0]                st_d;
  logic          [PKTS-1:0][ STREAM_W-1:0] hstr_q;
  logic          [PKTS-1:0]                no_hash_q;
  logic          [PKTS-1:0]                in_done_q;
  logic          [PKTS-1:0]                in_done_d;
  logic          [PKTS-1:0]                blk_q;
  logic          [PKTS-1:0]                blk_d;
  logic          [PKTS-1:0]                cancel_q;
  logic          [PKTS-1:0]                cancel_d;
  logic          [PKTS-1:0]                tl_q;
  logic          [PKTS-1:0]                tl_d;
  logic          [PKTS-1:0]                flushed_q;
  logic          [PKTS-1:0]                flushed_d;
  logic          [PKTS-1:0]                taken_q;
  logic          [PKTS-1:0]                taken_d;
  logic          [PKTS-1:0]                hsh_on_q;
  logic          [PKTS-1:0]                hsh_on_d;
  logic          [PKTS-1:0]                hrd_done_q;
  logic          [PKTS-1:0]                hrd_done_d;
  logic          [PKTS-1:0]                hash_end_q;
  logic          [PKTS-1:0]                hash_end_d;
  logic          [PKTS-1:0]                egr_done_q;
  logic          [PKTS-1:0]                egr_done_d;
  logic          [PKTS-1:0]                unfinished;
  logic          [PKTS-1:0]                older_than_job;
  logic          [PKTS-1:0]                hold;

  logic          [    PW:0]                head_q;
  logic          [    PW:0]                head_d;
  logic          [    PW:0]                tail_q;
  logic          [    PW:0]                tail_d;
  logic          [    PW:0]                ent_used;  // entries in use, modulo 2^(PW+1)
  logic          [  PW-1:0]                cur_q;  // entry the ingress writes
  logic          [  PW-1:0]                upd_idx;
  logic          [    AW:0]                free_ptr_q;
  logic          [    AW:0]                free_ptr_d;
  logic          [  PW-1:0]                job_idx_q;
  logic          [  PW-1:0]                job_idx_d;
  logic          [    PW:0]                job_cnt_q;  // entries from head to job_idx
  logic          [    PW:0]                egr_cnt_q;  // entries from head to the egress
  logic                                    job_valid_q;
  logic                                    job_valid_d;
  hce_inl_job_t                            job_q;
  hce_inl_job_t                            job_d;
  logic                                    flush_q;
  logic                                    flush_d;
  logic          [    15:0]                index_cnt_q;
  logic                                    retire;
  logic                                    empty;
  logic          [  PW-1:0]                hd;
  logic          [    AW:0]                hd_end;
  logic          [    AW:0]                egr_rel;
  logic          [    AW:0]                hsh_rel;
  logic          [    AW:0]                egr_off;
  logic          [    AW:0]                hsh_off;
  logic          [    AW:0]                rel_off;
  logic                                    job_take;
  logic                                    job_qual;
  logic                                    job_skip;
  logic                                    job_load;
  logic          [  PW-1:0]                ji;

  assign hd = head_q[PW-1:0];
  assign ji = job_idx_q;
  assign full_o = (head_q[PW-1:0] == tail_q[PW-1:0]) && (head_q[PW] != tail_q[PW]);
  assign empty = (head_q == tail_q);
  assign upd_idx = ing_alloc_i ? tail_q[PW-1:0] : cur_q;
  assign cur_is_head_o = !empty && (hd == cur_q);
  // The difference is taken in the pointers' own width so that it wraps with them; widening
  // the subtraction itself would zero-extend the pointers and lose the modulo.
  assign ent_used = tail_q - head_q;
  assign pkt_cnt_o = 8'(ent_used);

  // ---------------------------------------------------------------------------------------------
  // Per-entry flags
  // ---------------------------------------------------------------------------------------------
  // A packet to be hashed (not cancelled) holds its words until the reader is past them, also
  // before its job is taken; the release never overtakes the reader. A job's STATUS word comes
  // after its read stream has ended (a zero-byte job reads nothing), so an ended hash holds
  // nothing.
  assign hold = vld_q & ~cancel_q & ~hrd_done_q & ~hash_end_q;
  assign unfinished = vld_q & taken_q & ~hash_end_q & ~cancel_q;

  always_comb begin
    vld_d      = vld_q;
    in_done_d  = in_done_q;
    blk_d      = blk_q;
    cancel_d   = cancel_q;
    tl_d       = tl_q;
    flushed_d  = flushed_q;
    taken_d    = taken_q;
    hsh_on_d   = hsh_on_q;
    hrd_done_d = hrd_done_q;
    hash_end_d = hash_end_q;
    egr_done_d = egr_done_q;
    st_d       = st_q;
    if (ing_alloc_i) begin
      vld_d[upd_idx]      = 1'b1;
      in_done_d[upd_idx]  = 1'b0;
      blk_d[upd_idx]      = 1'b0;
      cancel_d[upd_idx]   = ing_no_hash_i;
      tl_d[upd_idx]       = 1'b0;
      flushed_d[upd_idx]  = 1'b0;
      taken_d[upd_idx]    = 1'b0;
      hsh_on_d[upd_idx]   = 1'b0;
      hrd_done_d[upd_idx] = 1'b0;
      hash_end_d[upd_idx] = 1'b0;
      egr_done_d[upd_idx] = 1'b0;
      st_d[upd_idx]       = ing_status_i;
    end
    if (ing_blk_i) begin
      blk_d[upd_idx] = 1'b1;
    end
    if (ing_tl_i) begin
      tl_d[upd_idx]     = 1'b1;
      cancel_d[upd_idx] = 1'b1;
      if (st_d[upd_idx] == ST_OK) begin
        st_d[upd_idx] = ST_PACKET_TOO_LONG;
      end
    end
    if (ing_last_i) begin
      in_done_d[upd_idx] = 1'b1;
    end
    if (hrd_start_i) begin
      hsh_on_d[hrd_start_pkt_i] = 1'b1;
    end
    if (hrd_done_i) begin
      hrd_done_d[hrd_done_pkt_i] = 1'b1;
    end
    if (hend_i) begin
      hash_end_d[hend_pkt_i] = 1'b1;
      // The stream-level status of a RECORD packet is kept; its hash status goes to the CQ.
      if ((st_d[hend_pkt_i] == ST_OK) && (snap_q[hend_pkt_i].mode == INL_APPEND)) begin
        st_d[hend_pkt_i] = hend_status_i;
      end
    end
    if (egr_poison_i && (st_d[egr_pkt_i] == ST_OK)) begin
      st_d[egr_pkt_i] = ST_DATA_ECC;
    end
    egr_done_d = egr_done_d | egr_done_i;
    if (job_take) begin
      taken_d[ji] = 1'b1;
    end
    if (retire) begin
      vld_d[hd] = 1'b0;
    end
    // A flush drops every packet in the table; their hashes end as the jobs' STATUS words come.
    if (flush_i) begin
      for (int unsigned e = 0; e < PKTS; e++) begin
        if (vld_d[e]) begin
          flushed_d[e] = 1'b1;
          cancel_d[e]  = 1'b1;
          if (st_d[e] == ST_OK) begin
            st_d[e] = ST_ABORTED;
          end
        end
      end
    end
    // An engine-only reset ends every job in flight without its STATUS word.
    if (eng_abort_i) begin
      for (int unsigned e = 0; e < PKTS; e++) begin
        if (vld_d[e] && taken_d[e] && !hash_end_d[e]) begin
          hash_end_d[e] = 1'b1;
          hrd_done_d[e] = 1'b1;
          // A RECORD packet's stream status stays; its job writes no record after the reset.
          if ((st_d[e] == ST_OK) && (snap_q[e].mode == INL_APPEND)) begin
            st_d[e] = ST_ABORTED;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Release of the head packet's words and retirement
  // ---------------------------------------------------------------------------------------------
  // Release positions are compared as distances from the free pointer: every position of the
  // head packet that still matters lies in [free_ptr, wr_ptr], at most DEPTH words ahead, so
  // the distance is exact whatever the packet's length (a packet may be many buffers long).
  // End of the head packet: data and digest slot once TLAST is in, else what is written.
  assign hd_end = in_done_q[hd] ? (end_q[hd] + (AW + 1)'(dg_n_q[hd])) : wr_ptr_i;
  // The egress has issued every word of the head once it serves a later entry (its TLAST beat
  // may still be on the way, so egr_done can lag).
  assign egr_rel = (egr_done_q[hd] || (egr_cnt_q != '0)) ? hd_end :
      ((egr_on_i && (egr_idx_i == hd)) ? egr_ptr_i : free_ptr_q);
  assign hsh_rel = hsh_on_q[hd] ? hrd_pos_i[hstr_q[hd]] : free_ptr_q;
  assign egr_off = egr_rel - free_ptr_q;
  assign hsh_off = hsh_rel - free_ptr_q;
  assign rel_off = (hold[hd] && (hsh_off < egr_off)) ? hsh_off : egr_off;
  assign egr_avail_o = (egr_cnt_q != (tail_q - head_q));
  // The head retires only once the offer pointer has passed it (taken or skipped), so an
  // offered job never outlives its entry, and only after its job's STATUS word: a late STATUS
  // never meets a reused entry.
  // No entry retires while the aclk-domain units are in reset: its error-log record would meet
  // a log in reset.
  assign retire = !empty && (job_cnt_q != '0) && (egr_cnt_q != '0) && egr_done_q[hd] &&
      !hold[hd] && (!taken_q[hd] || hash_end_q[hd]) && !eng_cut_i;

  always_comb begin
    head_d = head_q;
    free_ptr_d = free_ptr_q;
    if (retire) begin
      head_d = head_q + 1'b1;
      free_ptr_d = end_q[hd] + (AW + 1)'(dg_n_q[hd]);
    end else if (!empty) begin
      free_ptr_d = free_ptr_q + rel_off;
    end
  end

  assign tail_d = ing_alloc_i ? (tail_q + 1'b1) : tail_q;

  // ---------------------------------------------------------------------------------------------
  // Job offer: one register, loaded in arrival order.
  // ---------------------------------------------------------------------------------------------
  // Entries older than the offer pointer are those between head and it (ring order).
  always_comb begin
    for (int unsigned e = 0; e < PKTS; e++) begin
      older_than_job[e] = (PW'(e - hd) < PW'(job_idx_q - hd)) && !empty;
    end
  end

  assign job_take = job_valid_q && job_ready_i;
  // The offer pointer reaches the tail when every allocated packet has been offered or skipped.
  assign job_qual = !job_valid_q && vld_q[ji] && (job_cnt_q != (tail_q - head_q)) &&
      !cancel_q[ji] &&
      (in_done_q[ji] || (OPEN_JOBS && blk_q[ji] && !(|(unfinished & older_than_job))));
  assign job_skip = !job_valid_q && vld_q[ji] && (job_cnt_q != (tail_q - head_q)) && cancel_q[ji];
  assign job_load = job_qual;

  always_comb begin
    job_d = job_q;
    job_valid_d = job_valid_q;
    job_idx_d = job_idx_q;
    if (job_take) begin
      job_valid_d = 1'b0;
      job_idx_d   = job_idx_q + 1'b1;
    end else if (job_load) begin
      job_valid_d = 1'b1;
      job_d.pkt = 5'(ji);
      job_d.tid = tid_q[ji];
      job_d.snap = snap_q[ji];
      job_d.len_open = !in_done_q[ji];
      job_d.len = in_done_q[ji] ? bytes_q[ji] : ing_max_len_i;
    end else if (job_skip) begin
      job_idx_d = job_idx_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Flush: busy until the table is empty (the ingress closed its packet at the flush's start).
  // ---------------------------------------------------------------------------------------------
  assign flush_d = flush_i ? 1'b1 : ((flush_q && empty) ? 1'b0 : flush_q);
  assign flush_busy_o = flush_q;

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vld_q       <= '0;
      in_done_q   <= '0;
      blk_q       <= '0;
      cancel_q    <= '0;
      tl_q        <= '0;
      flushed_q   <= '0;
      taken_q     <= '0;
      hsh_on_q    <= '0;
      hrd_done_q  <= '0;
      hash_end_q  <= '0;
      egr_done_q  <= '0;
      st_q        <= '{default: ST_OK};
      head_q      <= '0;
      tail_q      <= '0;
      cur_q       <= '0;
      free_ptr_q  <= '0;
      job_idx_q   <= '0;
      job_cnt_q   <= '0;
      egr_cnt_q   <= '0;
      job_valid_q <= 1'b0;
      flush_q     <= 1'b0;
      index_cnt_q <= '0;
    end else begin
      vld_q       <= vld_d;
      in_done_q   <= in_done_d;
      blk_q       <= blk_d;
      cancel_q    <= cancel_d;
      tl_q        <= tl_d;
      flushed_q   <= flushed_d;
      taken_q     <= taken_d;
      hsh_on_q    <= hsh_on_d;
      hrd_done_q  <= hrd_done_d;
      hash_end_q  <= hash_end_d;
      egr_done_q  <= egr_done_d;
      st_q        <= st_d;
      head_q      <= head_d;
      tail_q      <= tail_d;
      free_ptr_q  <= free_ptr_d;
      job_idx_q   <= job_idx_d;
      job_valid_q <= job_valid_d;
      flush_q     <= flush_d;
      if (ing_alloc_i) begin
        cur_q       <= tail_q[PW-1:0];
        index_cnt_q <= index_cnt_q + 1'b1;
      end
      // job_cnt counts entries from head to the offer pointer: up when the pointer moves, down
      // when the head retires.
      job_cnt_q <= job_cnt_q + (PW + 1)'(job_idx_d != job_idx_q) - (PW + 1)'(retire);
      egr_cnt_q <= egr_cnt_q + (PW + 1)'(egr_adv_i) - (PW + 1)'(retire);
    end
  end

  // Entry payload: written at allocation and TLAST, or when a stream takes the packet.
  always_ff @(posedge clk_i) begin
    if (ing_alloc_i) begin
      snap_q[upd_idx] <= ing_snap_i;
      tid_q[upd_idx] <= ing_tid_i;
      start_q[upd_idx] <= wr_ptr_i;
      dg_n_q[upd_idx] <= ing_no_hash_i ? '0 : ing_dg_n_i;
      no_hash_q[upd_idx] <= ing_no_hash_i;
      index_q[upd_idx] <= index_cnt_q;
    end
    if (ing_tl_i) begin
      dg_n_q[upd_idx] <= '0;
    end
    if (ing_last_i) begin
      end_q[upd_idx]   <= ing_end_i;
      bytes_q[upd_idx] <= ing_bytes_i;
    end
    if (hrd_start_i) begin
      hstr_q[hrd_start_pkt_i] <= hrd_start_str_i;
    end
    if (job_load) begin
      job_q <= job_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------------
  assign free_ptr_o = free_ptr_q;
  assign job_valid_o = job_valid_q;
  assign job_o = job_q;
  assign ent_vld_o = vld_q;
  assign ent_tid_o = tid_q;
  assign ent_start_o = start_q;
  assign ent_end_o = end_q;
  assign ent_dg_n_o = dg_n_q;
  assign ent_in_done_o = in_done_q;
  assign ent_cancel_o = cancel_q;
  assign ent_flushed_o = flushed_q;
  assign ent_hash_end_o = hash_end_q;
  assign ent_egr_done_o = egr_done_q;
  assign ent_status_o = st_q;
  // Cut-through: RECORD, unhashed, too-long or flushed packets leave without waiting.
  always_comb begin
    for (int unsigned e = 0; e < PKTS; e++) begin
      ent_cut_o[e] = (snap_q[e].mode == INL_RECORD) || no_hash_q[e] || tl_q[e] || flushed_q[e];
    end
  end

  // One record per retired packet with a non-OK status.
  assign err_valid_o = retire && (st_q[hd] != ST_OK);
  assign err_o.status = st_q[hd];
  assign err_o.tid = tid_q[hd];
  assign err_o.queue = (st_q[hd] == ST_STREAM_TID) ? '0 : snap_q[hd].queue;
  assign err_o.index = index_q[hd];

endmodule
