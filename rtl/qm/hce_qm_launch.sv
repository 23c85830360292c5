// hce_qm_launch: arbitration, descriptor read, decode and launch of the queue manager.
// Function : a weighted round-robin arbiter (hce_qm_arb, work-conserving) grants one requesting
//            queue per cycle while the launch stage has room; the grant reads the queue's head
//            descriptor from the prefetch buffer, hce_qm_decode validates it and the entry
//            enters a FIFO of OUT_DEPTH entries. A head offered by the fetch bypass (the
//            descriptor whose last beat is written in this cycle, only while no buffer read is
//            in flight) is decoded from the fetch's assembly register and enters the FIFO at the
//            end of its grant cycle, without a buffer read. Entries leave in grant order: a valid
//            descriptor on job_o (with a job id from the free list and the job-table write in
//            the same cycle), any other on dcpl_o. A counted entry (granted while its queue was
//            not aborting) that reaches the FIFO head follows its queue's mark: ABORTED (sent
//            on dcpl_o), dropped (leaves without output) or none. An entry once offered on a
//            port keeps its offer until the transfer. Grants are issued against a credit count
//            of OUT_DEPTH, so every buffer read finds a FIFO entry. Job ids: DISPATCH_WINDOW
//            ids, the next one held in a register until used; cw_job_free returns an id.
//            INLINE_EN: the inline unit's job offer is one more requester of the arbiter, after
//            the queues, with its own weight; its grant reads no buffer, its entry (built by the
//            inline unit) follows the grant through the two read stages, so it enters the FIFO
//            in grant order, and leaves on job_o with the job-table write (inl set).
// Latency  : grant in cycle t, buffer data in t+2, entry in the FIFO (and on job_o or dcpl_o)
//            from t+3; a bypass grant in t is on job_o or dcpl_o from t+1. One grant and one
//            launch per cycle.
// Handshake: job_o and dcpl_o valid/ready, valid and payload held until the transfer;
//            jt_wr_* has no ready and pulses with the job_o transfer.
module hce_qm_launch
  import hce_pkg::*;
  import hce_qm_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 8,
    parameter int unsigned NUM_CONTEXTS = 64,
    parameter int unsigned NUM_KEYS = 16,
    parameter int unsigned PREFETCH_PER_QUEUE = 4,
    parameter int unsigned DISPATCH_WINDOW = 16,
    parameter int unsigned OUT_DEPTH = 4,  // launch FIFO entries and grant credits
    parameter bit VERIFY = 0,  // recomputation: vfy bit and placement stamp
    parameter bit MASKED_KECCAK = 0,  // descriptor flag masked legal on one-shot Keccak jobs
    parameter bit INLINE_EN = 0,  // the inline unit's job offer as one more requester
    localparam int unsigned QW = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1,
    localparam int unsigned SLOT_W = $clog2(NUM_QUEUES * PREFETCH_PER_QUEUE)
) (
    input  logic                                             clk_i,                // clock
    input  logic                                             rst_ni,               // reset
    // Queue state
    input  logic            [NUM_QUEUES-1:0][           7:0] weight_i,             // WRR weight
    input  logic            [NUM_QUEUES-1:0]                 vfy_policy_i,         // VERIFY
    input  hce_vfy_cfg_t                                     vfy_cfg_i,            // placement
    input  logic            [NUM_QUEUES-1:0]                 req_i,                // requests
    input  logic            [NUM_QUEUES-1:0]                 aborting_i,           // aborting
    input  logic            [NUM_QUEUES-1:0][           1:0] head_resp_i,          // head RRESP
    input  logic            [NUM_QUEUES-1:0][    SLOT_W-1:0] head_slot_i,          // head slot
    input  logic            [NUM_QUEUES-1:0]                 head_byp_i,           // bypass head
    input  logic            [        QW-1:0]                 byp_queue_i,          // its queue
    input  hce_desc_t                                        byp_desc_i,           // descriptor
    output logic                                             byp_en_o,             // reads idle
    input  logic            [NUM_QUEUES-1:0][RING_IDX_W-1:0] grant_ptr_i,          // SQ index
    input  logic            [NUM_QUEUES-1:0]                 mark_conv_i,          // ABORTED
    input  logic            [NUM_QUEUES-1:0]                 mark_drop_i,          // drop
    output logic            [NUM_QUEUES-1:0]                 grant_o,              // granted
    output logic            [NUM_QUEUES-1:0]                 pop_o,                // entry out
    output logic            [NUM_QUEUES-1:0]                 pop_counted_o,        // counted
    output logic            [NUM_QUEUES-1:0]                 pop_conv_o,           // as ABORTED
    output logic            [NUM_QUEUES-1:0]                 pop_drop_o,           // dropped
    output logic            [NUM_QUEUES-1:0]                 lock_plain_o,         // offered
    output logic            [NUM_QUEUES-1:0]                 desc_err_o,           // error cpl
    output logic                                             busy_o,               // not empty
    // Prefetch buffer read
    output logic                                             buf_rd_en_o,          // read
    output logic            [    SLOT_W-1:0]                 buf_rd_slot_o,        // slot
    input  logic                                             buf_rd_valid_i,       // data valid
    input  hce_desc_t                                        buf_rd_desc_i,        // descriptor
    input  logic                                             buf_rd_uncorr_i,      // ECC error
    // Job out
    output logic                                             job_valid_o,          // job valid
    input  logic                                             job_ready_i,          // job ready
    output hce_job_t                                         job_o,                // job
    output logic                                             jt_wr_valid_o,        // table write
    output logic            [  JOB_ID_W-1:0]                 jt_wr_job_id_o,       // table index
    output hce_jt_entry_t                                    jt_wr_entry_o,        // table entry
    // Direct completions
    output logic                                             dcpl_valid_o,         // valid
    input  logic                                             dcpl_ready_i,         // ready
    output hce_direct_cpl_t                                  dcpl_o,               // completion
    // Job ids returned by the completion writer
    input  logic                                             cw_job_free_valid_i,  // id free
    input  logic            [  JOB_ID_W-1:0]                 cw_job_free_id_i,     // id
    // Inline job offer (INLINE_EN; payload stable while offered) and its job-table fields
    input  logic                                             inl_valid_i,          // offered
    output logic                                             inl_ready_o,          // granted
    input  logic            [           7:0]                 inl_weight_i,         // WRR weight
    input  logic            [     QID_W-1:0]                 inl_queue_i,          // bound queue
    input  logic            [           4:0]                 inl_pkt_i,            // packet
    input  logic            [     LEN_W-1:0]                 inl_out_len_i,        // resolved
    input  hce_desc_t                                        inl_desc_i,           // job fields
    output logic                                             jt_wr_inl_o,          // inline job
    output logic            [           4:0]                 jt_wr_pkt_o           // its packet
);

  localparam int unsigned CREDIT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned WIN = DISPATCH_WINDOW;
  localparam int unsigned WIN_W = $clog2(WIN);

  // Four entries cover the 2-cycle buffer read at one grant per cycle.
  if (OUT_DEPTH < 3) begin : gen_err_depth
    $error("hce_qm_launch: OUT_DEPTH must be at least 3");
  end

  // Arbitration (requester NUM_QUEUES: the inline offer, INLINE_EN only)
  localparam int unsigned NA = NUM_QUEUES + (INLINE_EN ? 1 : 0);
  localparam int unsigned NA_W = (NA > 1) ? $clog2(NA) : 1;
  logic          [                 NA-1:0]      arb_req;
  logic          [                 NA-1:0][7:0] arb_weight;
  logic          [                 NA-1:0]      arb_gnt_all;
  logic          [               NA_W-1:0]      arb_gnt_all_idx;
  logic                                         inl_gnt;
  logic                                         inl_fire;  // grant of the inline offer
  logic                                         inl_s2;  // the entry at the read stage 2 is inline
  hce_qm_entry_t                                inl_entry_s2;
  hce_qm_entry_t                                push_entry;
  logic          [         NUM_QUEUES-1:0]      arb_gnt;
  logic          [                 QW-1:0]      arb_gnt_idx;
  logic                                         credit_ok;
  logic                                         grant_fire;
  logic                                         byp_fire;  // grant of a bypass head
  logic                                         rd_fire;  // grant with a buffer read
  logic          [           CREDIT_W-1:0]      credit_q;
  logic          [           CREDIT_W-1:0]      credit_d;
  // Read pipeline
  hce_qm_meta_t                                 meta_s0;
  logic                                         valid_s1_q;
  hce_qm_meta_t                                 meta_s1_q;
  logic                                         valid_s2_q;
  hce_qm_meta_t                                 meta_s2_q;
  hce_qm_meta_t                                 meta_byp;
  hce_desc_t                                    dec_desc;
  hce_qm_meta_t                                 dec_meta;
  logic                                         dec_uncorr;
  hce_qm_entry_t                                dec_entry;
  logic                                         fifo_push;
  // Output FIFO
  logic                                         out_valid;
  logic                                         out_pop;
  hce_qm_entry_t                                out_entry;
  logic                                         fifo_in_ready;
  logic          [$clog2(OUT_DEPTH+1)-1:0]      fifo_count;
  logic                                         job_fire;
  logic                                         dcpl_fire;
  logic                                         drop_fire;
  // FIFO head: its queue's mark, and the offer that must be kept until the transfer
  logic          [                 QW-1:0]      head_queue;
  logic                                         head_conv;
  logic                                         head_drop;
  logic                                         head_offer;
  logic                                         head_keep_q;  // head offered, not taken
  logic                                         head_conv_q;  // ... as ABORTED
  // Job ids
  logic          [                WIN-1:0]      id_free_q;  // free ids, excluding next_id_q
  logic          [                WIN-1:0]      id_free_d;
  logic          [           JOB_ID_W-1:0]      next_id_q;
  logic          [           JOB_ID_W-1:0]      next_id_d;
  logic                                         next_id_valid_q;
  logic                                         next_id_valid_d;
  logic          [           JOB_ID_W-1:0]      id_pick;

  // ---------------------------------------------------------------------------------------------
  // Weighted round-robin grant, issued against the launch-stage credits
  // ---------------------------------------------------------------------------------------------
  if (INLINE_EN) begin : gen_arb_inl
    assign arb_req    = {inl_valid_i, req_i};
    assign arb_weight = {inl_weight_i, weight_i};
    assign inl_gnt    = arb_gnt_all[NA-1];
  end else begin : gen_arb_q
    assign arb_req    = req_i;
    assign arb_weight = weight_i;
    assign inl_gnt    = 1'b0;
    logic unused_inl;
    assign unused_inl = ^{inl_valid_i, inl_weight_i};
  end

  if (NA > 1) begin : gen_arb
    hce_qm_arb #(
        .N       (NA),
        .WEIGHT_W(8)
    ) u_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (arb_req),
        .weight_i (arb_weight),
        .accept_i (grant_fire),
        .gnt_o    (arb_gnt_all),
        .gnt_idx_o(arb_gnt_all_idx)
    );
  end else begin : gen_single
    assign arb_gnt_all     = arb_req;
    assign arb_gnt_all_idx = '0;
  end

  // The inline requester's index (NUM_QUEUES) may alias a queue in QW bits; every use of the
  // index below is gated off for an inline grant (no buffer read, side information unused).
  assign arb_gnt     = arb_gnt_all[NUM_QUEUES-1:0];
  assign arb_gnt_idx = QW'(arb_gnt_all_idx);
  logic unused_gnt_idx;
  assign unused_gnt_idx = ^arb_gnt_all_idx;

  assign credit_ok      = (credit_q < CREDIT_W'(OUT_DEPTH));
  assign grant_fire     = credit_ok && (|arb_gnt_all);
  assign grant_o        = grant_fire ? arb_gnt : '0;
  assign inl_fire       = grant_fire && inl_gnt;
  assign inl_ready_o    = inl_fire;

  always_comb begin
    credit_d = credit_q;
    if (grant_fire && !out_pop) begin
      credit_d = credit_q + 1'b1;
    end else if (out_pop && !grant_fire) begin
      credit_d = credit_q - 1'b1;
    end
  end

  always_comb begin
    meta_s0          = '0;
    meta_s0.queue    = QID_W'(arb_gnt_idx);
    meta_s0.sq_idx   = 16'(grant_ptr_i[arb_gnt_idx]);
    meta_s0.aborted  = aborting_i[arb_gnt_idx];
    meta_s0.resp     = head_resp_i[arb_gnt_idx];
    meta_s0.buf_addr = 16'(head_slot_i[arb_gnt_idx]);
  end

  // A bypass head is offered only while no buffer read is in flight, so its entry cannot meet
  // a buffer read's entry at the FIFO input and the entries stay in grant order.
  assign byp_en_o      = !valid_s1_q && !valid_s2_q;
  assign byp_fire      = grant_fire && (|(arb_gnt & head_byp_i));
  assign rd_fire       = grant_fire && !byp_fire;
  assign buf_rd_en_o   = rd_fire && !inl_fire;
  assign buf_rd_slot_o = head_slot_i[arb_gnt_idx];

  // Side information of a bypass head: its queue comes from the fetch's R register, not from
  // the grant, so the decode runs beside the arbitration.
  always_comb begin
    meta_byp          = '0;
    meta_byp.queue    = QID_W'(byp_queue_i);
    meta_byp.sq_idx   = 16'(grant_ptr_i[byp_queue_i]);
    meta_byp.aborted  = aborting_i[byp_queue_i];
    meta_byp.resp     = head_resp_i[byp_queue_i];
    meta_byp.buf_addr = 16'(head_slot_i[byp_queue_i]);
  end

  // ---------------------------------------------------------------------------------------------
  // Side information beside the 2-cycle buffer read
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s1_q <= 1'b0;
      valid_s2_q <= 1'b0;
      credit_q   <= '0;
    end else begin
      valid_s1_q <= rd_fire;
      valid_s2_q <= valid_s1_q;
      credit_q   <= credit_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_fire) begin
      meta_s1_q <= meta_s0;
    end
    if (valid_s1_q) begin
      meta_s2_q <= meta_s1_q;
    end
  end

  // One decoder: the buffer read data while a read completes (valid_s2_q, a flop, so the
  // select does not wait for the grant), else the bypass descriptor.
  always_comb begin
    if (valid_s2_q) begin
      dec_desc   = buf_rd_desc_i;
      dec_meta   = meta_s2_q;
      dec_uncorr = buf_rd_uncorr_i;
    end else begin
      dec_desc   = byp_desc_i;
      dec_meta   = meta_byp;
      dec_uncorr = 1'b0;
    end
  end

  hce_qm_decode #(
      .NUM_CONTEXTS (NUM_CONTEXTS),
      .NUM_KEYS     (NUM_KEYS),
      .VERIFY       (VERIFY),
      .MASKED_KECCAK(MASKED_KECCAK)
  ) u_decode (
      .desc_i      (dec_desc),
      .meta_i      (dec_meta),
      .vfy_policy_i(vfy_policy_i[dec_meta.queue[QW-1:0]]),
      .vfy_cfg_i   (vfy_cfg_i),
      .uncorr_i    (dec_uncorr),
      .entry_o     (dec_entry)
  );

  // ---------------------------------------------------------------------------------------------
  // Inline entry: built at the grant from the offer, carried beside the read stages
  // ---------------------------------------------------------------------------------------------
  if (INLINE_EN) begin : gen_inl_stage
    hce_qm_entry_t inl_entry_s0;
    hce_qm_entry_t inl_entry_s1_q;
    hce_qm_entry_t inl_entry_s2_q;
    logic          inl_s1_q;
    logic          inl_s2_q;

    always_comb begin
      inl_entry_s0         = '0;
      inl_entry_s0.is_job  = 1'b1;
      inl_entry_s0.counted = 1'b0;  // no queue mark applies: the unit handles its own aborts
      inl_entry_s0.queue   = inl_queue_i;
      inl_entry_s0.sq_idx  = 16'(inl_pkt_i);
      inl_entry_s0.status  = ST_OK;
      inl_entry_s0.out_len = inl_out_len_i;
      inl_entry_s0.desc    = inl_desc_i;
      inl_entry_s0.inl     = 1'b1;
      inl_entry_s0.pkt     = inl_pkt_i;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        inl_s1_q <= 1'b0;
        inl_s2_q <= 1'b0;
      end else begin
        inl_s1_q <= inl_fire;
        inl_s2_q <= inl_s1_q;
      end
    end

    always_ff @(posedge clk_i) begin
      if (inl_fire) begin
        inl_entry_s1_q <= inl_entry_s0;
      end
      if (inl_s1_q) begin
        inl_entry_s2_q <= inl_entry_s1_q;
      end
    end

    assign inl_s2       = inl_s2_q;
    assign inl_entry_s2 = inl_entry_s2_q;
  end else begin : gen_no_inl_stage
    assign inl_s2       = 1'b0;
    assign inl_entry_s2 = '0;
    logic unused_inl_job;
    assign unused_inl_job = ^{inl_queue_i, inl_pkt_i, inl_out_len_i, inl_desc_i};
  end

  // A read stage 2 holds either a buffer read or an inline entry, never both.
  assign fifo_push  = buf_rd_valid_i || byp_fire || inl_s2;
  assign push_entry = inl_s2 ? inl_entry_s2 : dec_entry;

  // ---------------------------------------------------------------------------------------------
  // Launch FIFO and output ports
  // ---------------------------------------------------------------------------------------------
  hce_sync_fifo #(
      .WIDTH($bits(hce_qm_entry_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (fifo_push),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (push_entry),
      .out_valid_o(out_valid),
      .out_ready_i(out_pop),
      .out_data_o (out_entry),
      .count_o    (fifo_count)
  );

  // The mark of the head's queue applies to a counted head that has not been offered yet; an
  // offer already made stays as it was (valid and payload held until the transfer).
  assign head_queue = out_entry.queue[QW-1:0];
  assign head_conv = head_keep_q ? head_conv_q : (out_entry.counted && mark_conv_i[head_queue]);
  // An inline entry is never counted, so no mark applies to it.
  assign head_drop = !head_keep_q && out_entry.counted && mark_drop_i[head_queue];

  assign job_valid_o = out_valid && out_entry.is_job && !head_conv && !head_drop && next_id_valid_q;
  assign dcpl_valid_o = out_valid && (!out_entry.is_job || head_conv) && !head_drop;
  assign job_fire = job_valid_o && job_ready_i;
  assign dcpl_fire = dcpl_valid_o && dcpl_ready_i;
  assign drop_fire = out_valid && head_drop;
  assign out_pop = job_fire || dcpl_fire || drop_fire;
  assign head_offer = job_valid_o || dcpl_valid_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_keep_q <= 1'b0;
      head_conv_q <= 1'b0;
    end else begin
      head_keep_q <= head_offer && !out_pop;
      head_conv_q <= head_conv;
    end
  end

  always_comb begin
    job_o        = '0;
    job_o.job_id = next_id_q;
    job_o.queue  = out_entry.queue;
    job_o.sq_idx = out_entry.sq_idx;
    job_o.desc   = out_entry.desc;
    job_o.vfy    = out_entry.vfy;
  end

  always_comb begin
    jt_wr_entry_o          = '0;
    jt_wr_entry_o.queue    = out_entry.queue;
    jt_wr_entry_o.sq_idx   = out_entry.sq_idx;
    jt_wr_entry_o.tag      = out_entry.desc.tag;
    jt_wr_entry_o.dst_addr = out_entry.desc.dst_addr[ADDR_W-1:0];
    jt_wr_entry_o.out_len  = out_entry.out_len;
    jt_wr_entry_o.irq      = out_entry.desc.flags.irq;
  end

  assign jt_wr_valid_o  = job_fire;
  assign jt_wr_job_id_o = next_id_q;
  assign jt_wr_inl_o    = out_entry.inl;
  assign jt_wr_pkt_o    = out_entry.pkt;

  always_comb begin
    dcpl_o        = '0;
    dcpl_o.queue  = out_entry.queue;
    dcpl_o.sq_idx = out_entry.sq_idx;
    dcpl_o.tag    = out_entry.desc.tag;
    dcpl_o.status = head_conv ? ST_ABORTED : out_entry.status;
    dcpl_o.detail = head_conv ? '0 : out_entry.detail;
  end

  // Per-queue view of the head: what left, and a counted head held on a port without a mark.
  // An inline entry belongs to no queue: it moves none of these.
  always_comb begin
    pop_o                     = '0;
    pop_counted_o             = '0;
    pop_conv_o                = '0;
    pop_drop_o                = '0;
    lock_plain_o              = '0;
    desc_err_o                = '0;
    pop_o[head_queue]         = out_pop && !out_entry.inl;
    pop_counted_o[head_queue] = out_pop && out_entry.counted;
    pop_conv_o[head_queue]    = dcpl_fire && head_conv;
    pop_drop_o[head_queue]    = drop_fire;
    lock_plain_o[head_queue]  = head_offer && !out_pop && out_entry.counted && !head_conv;
    desc_err_o[head_queue]    = dcpl_fire && !head_conv && (out_entry.status != ST_ABORTED);
  end

  assign busy_o = valid_s1_q || valid_s2_q || out_valid;

  // ---------------------------------------------------------------------------------------------
  // Job-id free list: the lowest free id is moved into next_id_q when it is empty or used
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    id_pick = '0;
    for (int i = WIN - 1; i >= 0; i--) begin
      if (id_free_q[i]) begin
        id_pick = JOB_ID_W'(i);
      end
    end
  end

  always_comb begin
    id_free_d       = id_free_q;
    next_id_d       = next_id_q;
    next_id_valid_d = next_id_valid_q;
    if (!next_id_valid_q || job_fire) begin
      next_id_valid_d = |id_free_q;
      next_id_d       = id_pick;
      if (|id_free_q) begin
        id_free_d[id_pick[WIN_W-1:0]] = 1'b0;
      end
    end
    if (cw_job_free_valid_i) begin
      id_free_d[cw_job_free_id_i[WIN_W-1:0]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_free_q       <= '1;
      next_id_q       <= '0;
      next_id_valid_q <= 1'b0;
    end else begin
      id_free_q       <= id_free_d;
      next_id_q       <= next_id_d;
      next_id_valid_q <= next_id_valid_d;
    end
  end

endmodule
