// hce_qm_fetch: descriptor prefetch of the queue manager (AR issue, R capture, slot tracking).
// Function : per queue, up to PREFETCH_PER_QUEUE descriptors in flight or buffered; a queue that
//            may fetch asks for n = min(submitted, free slots, entries to the ring end and to the
//            4 KiB page end) descriptors as one INCR burst of n * BEATS beats (ARID = {IDC_DESC,
//            queue}; at most 16 beats); a round-robin arbiter picks one queue per cycle into the
//            AR register. R beats of a queue come in order (one ID per queue): a beat counter and
//            fill pointer per queue place each beat in its buffer slot; the first non-OKAY RRESP
//            and the FENCE flag (beat 0, clear if that beat failed) are kept per slot. Slots are
//            consumed in order; reset_i clears a queue's slots and loads its fetch pointer from
//            reset_ptr_i. Bypass: an assembly register keeps the beats of the descriptor being
//            written; in its last beat's write cycle a queue with nothing buffered offers it as
//            head (head_byp_o, byp_desc_o) if its beats came in one unbroken run, none was
//            written while an injection could fire (buf_inj_open_i) and the launch reads are
//            idle (byp_en_i).
// Latency  : a new SQ tail reaches the AR register in its own cycle (AR valid one cycle later);
//            bounds and address are registered from the fetch pointer (a queue is not asked in
//            the cycle after its issue or reset). R is registered here,
//            then written into the buffer; a descriptor is ready in the cycle after its last
//            beat's write, or as a bypass head in that write's cycle.
// Handshake: desc_ar valid/ready (registered valid and payload); desc_r_ready_o is always high.
module hce_qm_fetch
  import hce_pkg::*;
#(
    parameter  int unsigned NUM_QUEUES         = 8,
    parameter  int unsigned PREFETCH_PER_QUEUE = 4,
    parameter  int unsigned AXI_DATA_W         = 128,
    localparam int unsigned QW                 = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1,
    localparam int unsigned BEATS              = DESC_W / AXI_DATA_W,
    localparam int unsigned BEAT_W             = $clog2(BEATS),
    localparam int unsigned SLOT_W             = $clog2(NUM_QUEUES * PREFETCH_PER_QUEUE)
) (
    input  logic                                         clk_i,            // clock
    input  logic                                         rst_ni,           // async reset, low
    // Queue state
    input  hce_qcfg_t   [NUM_QUEUES-1:0]                 qcfg_i,           // ring config
    input  logic        [NUM_QUEUES-1:0]                 fetch_en_i,       // may fetch
    input  logic        [NUM_QUEUES-1:0][RING_IDX_W-1:0] fetch_limit_i,    // fetch up to
    input  logic        [NUM_QUEUES-1:0]                 reset_i,          // clear state
    input  logic        [NUM_QUEUES-1:0][RING_IDX_W-1:0] reset_ptr_i,      // pointer after it
    output logic        [NUM_QUEUES-1:0]                 fetch_busy_o,     // reads in flight
    // Buffered descriptors, head of each queue
    input  logic        [NUM_QUEUES-1:0]                 consume_i,        // head taken
    output logic        [NUM_QUEUES-1:0]                 head_valid_o,     // head buffered
    output logic        [NUM_QUEUES-1:0]                 head_fence_o,     // head has FENCE
    output logic        [NUM_QUEUES-1:0][           1:0] head_resp_o,      // head RRESP
    output logic        [NUM_QUEUES-1:0][    SLOT_W-1:0] head_slot_o,      // head slot
    // Bypass of the buffer for the descriptor completing in this cycle
    input  logic                                         byp_en_i,         // launch reads idle
    output logic        [NUM_QUEUES-1:0]                 head_byp_o,       // head from bypass
    output logic        [        QW-1:0]                 byp_queue_o,      // its queue
    output hce_desc_t                                    byp_desc_o,       // its descriptor
    // Descriptor reads
    output logic                                         desc_ar_valid_o,  // AR valid
    input  logic                                         desc_ar_ready_i,  // AR ready
    output hce_axi_ax_t                                  desc_ar_o,        // AR payload
    input  logic                                         desc_r_valid_i,   // R valid
    output logic                                         desc_r_ready_o,   // R ready
    input  hce_axi_r_t                                   desc_r_i,         // R side info
    input  logic        [AXI_DATA_W-1:0]                 desc_r_data_i,    // R data
    // Prefetch buffer write
    output logic                                         buf_wr_valid_o,   // write a beat
    output logic        [    SLOT_W-1:0]                 buf_wr_slot_o,    // slot
    output logic        [    BEAT_W-1:0]                 buf_wr_beat_o,    // beat index
    output logic        [AXI_DATA_W-1:0]                 buf_wr_data_o,    // beat data
    input  logic                                         buf_inj_open_i    // write may flip
);

  localparam int unsigned PF = PREFETCH_PER_QUEUE;
  localparam int unsigned PF_W = $clog2(PF);
  localparam int unsigned CNT_W = PF_W + 1;  // slot pointers carry a wrap bit
  localparam int unsigned PAGE_IDX_W = 6;  // 64 descriptors per 4 KiB page
  localparam logic [2:0] AR_SIZE = 3'($clog2(AXI_DATA_W / 8));
  localparam int unsigned MAX_BURST_BEATS = 16;  // burst limit of the engine's AXI port
  localparam int unsigned BURST_DESC = (MAX_BURST_BEATS / BEATS < PF) ?
                                       MAX_BURST_BEATS / BEATS : PF;
  localparam int unsigned FENCE_BIT = 8 * 2 + 3;  // descriptor byte 2 bit 3: hce_flags_t.fence

  if (BEATS < 2 || BEATS * AXI_DATA_W != DESC_W) begin : gen_err_beats
    $error("hce_qm_fetch: AXI_DATA_W must divide the descriptor into at least 2 beats");
  end

  typedef logic [CNT_W-1:0] cnt_t;

  localparam cnt_t BURST_CAP = cnt_t'(BURST_DESC);

  // Per-queue fetch state
  logic        [NUM_QUEUES-1:0][RING_IDX_W-1:0]      fetch_ptr_q;
  logic        [NUM_QUEUES-1:0][RING_IDX_W-1:0]      fetch_ptr_d;
  cnt_t        [NUM_QUEUES-1:0]                      alloc_ptr_q;  // slots allocated to reads
  cnt_t        [NUM_QUEUES-1:0]                      alloc_ptr_d;
  cnt_t        [NUM_QUEUES-1:0]                      fill_ptr_q;  // slots with all beats
  cnt_t        [NUM_QUEUES-1:0]                      fill_ptr_d;
  cnt_t        [NUM_QUEUES-1:0]                      rd_ptr_q;  // slots consumed
  cnt_t        [NUM_QUEUES-1:0]                      rd_ptr_d;
  logic        [NUM_QUEUES-1:0][    BEAT_W-1:0]      beat_q;
  logic        [NUM_QUEUES-1:0][    BEAT_W-1:0]      beat_d;
  logic        [NUM_QUEUES-1:0][           1:0]      resp_acc_q;
  logic        [NUM_QUEUES-1:0][           1:0]      resp_acc_d;
  logic        [NUM_QUEUES-1:0][        PF-1:0][1:0] slot_resp_q;
  logic        [NUM_QUEUES-1:0][        PF-1:0][1:0] slot_resp_d;
  logic        [NUM_QUEUES-1:0][        PF-1:0]      slot_fence_q;
  logic        [NUM_QUEUES-1:0][        PF-1:0]      slot_fence_d;
  cnt_t        [NUM_QUEUES-1:0]                      bound_q;  // ring-end and page-end bound
  cnt_t        [NUM_QUEUES-1:0]                      bound_d;
  cnt_t        [NUM_QUEUES-1:0]                      fetch_n;  // descriptors to ask for
  logic        [NUM_QUEUES-1:0][    ADDR_W-1:0]      fetch_addr_q;  // address of fetch_ptr
  logic        [NUM_QUEUES-1:0][    ADDR_W-1:0]      fetch_addr_d;
  logic        [NUM_QUEUES-1:0]                      issued_q;  // issued or reset last cycle
  logic        [NUM_QUEUES-1:0]                      fetch_want;
  // AR arbitration and register
  logic        [NUM_QUEUES-1:0]                      ar_gnt;
  logic        [        QW-1:0]                      ar_gnt_idx;
  logic                                              ar_load;
  logic        [NUM_QUEUES-1:0]                      ar_issue;
  logic                                              ar_valid_q;
  hce_axi_ax_t                                       ar_q;
  hce_axi_ax_t                                       ar_d;
  // R capture
  logic                                              r_valid_q;
  logic        [        QW-1:0]                      r_queue_q;
  logic        [           1:0]                      r_resp_q;
  logic        [AXI_DATA_W-1:0]                      r_data_q;
  logic        [        QW-1:0]                      r_queue;
  logic        [    BEAT_W-1:0]                      r_beat;
  logic        [      PF_W-1:0]                      r_fill_slot;
  logic                                              r_first;
  logic                                              r_last;
  logic        [           1:0]                      r_resp_cur;
  // Bypass: beats 0 to BEATS-2 of the descriptor being written
  logic        [     BEATS-2:0][AXI_DATA_W-1:0]      asm_data_q;
  logic        [        QW-1:0]                      asm_queue_q;
  logic        [        QW-1:0]                      asm_queue_d;
  logic                                              asm_ok_q;  // one unbroken, unflipped run
  logic                                              asm_ok_d;
  logic        [NUM_QUEUES-1:0]                      buffered;  // descriptors in the buffer

  function automatic cnt_t cap_pf(logic [RING_IDX_W:0] value);
    return (value >= (RING_IDX_W + 1)'(PF)) ? cnt_t'(PF) : cnt_t'(value);
  endfunction

  function automatic cnt_t min_cnt(cnt_t a, cnt_t b);
    return (a < b) ? a : b;
  endfunction

  function automatic logic [RING_IDX_W-1:0] ring_mask(logic [3:0] log2);
    return (log2 >= 4'(RING_LOG2_MAX)) ? '1 : RING_IDX_W'((1 << log2) - 1);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Per-queue request: the ring-end and page-end bounds and the address are registered from the
  // fetch pointer; the submitted count (a 12-bit difference of two flops) and the free slots (a
  // 3-bit difference) are taken in the cycle of the request.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic [RING_IDX_W-1:0] mask;
      logic [RING_IDX_W-1:0] to_wrap_m1;
      logic [PAGE_IDX_W-1:0] page_idx;
      logic [PAGE_IDX_W-1:0] to_page_m1;
      logic [    ADDR_W-1:0] base;
      cnt_t                  n_wrap;  // entries to the ring end
      cnt_t                  n_page;  // entries to the page end
      mask = ring_mask(qcfg_i[q].sq_log2);
      to_wrap_m1 = ~fetch_ptr_q[q] & mask;
      base = {qcfg_i[q].sq_base[ADDR_W-1:6], 6'b0};
      page_idx = base[11:6] + fetch_ptr_q[q][PAGE_IDX_W-1:0];
      to_page_m1 = ~page_idx;
      n_wrap = cap_pf({1'b0, to_wrap_m1} + 1'b1);
      n_page = cap_pf((RING_IDX_W + 1)'(to_page_m1) + 1'b1);
      bound_d[q] = min_cnt(n_wrap, n_page);
      fetch_addr_d[q] = base + ADDR_W'({fetch_ptr_q[q], 6'b0});
    end
  end

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic [RING_IDX_W-1:0] avail;
      cnt_t                  space;
      avail = (fetch_limit_i[q] - fetch_ptr_q[q]) & ring_mask(qcfg_i[q].sq_log2);
      space = cnt_t'(PF) - (alloc_ptr_q[q] - rd_ptr_q[q]);
      fetch_n[q] = min_cnt(min_cnt(cap_pf({1'b0, avail}), bound_q[q]), min_cnt(space, BURST_CAP));
      fetch_want[q] = fetch_en_i[q] && !reset_i[q] && (fetch_n[q] != '0) && !issued_q[q];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bound_q <= '0;
    end else begin
      bound_q <= bound_d;
    end
  end

  always_ff @(posedge clk_i) begin
    fetch_addr_q <= fetch_addr_d;
  end

  // ---------------------------------------------------------------------------------------------
  // AR arbitration and register
  // ---------------------------------------------------------------------------------------------
  if (NUM_QUEUES > 1) begin : gen_ar_arb
    hce_rr_arb #(
        .N(NUM_QUEUES)
    ) u_ar_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (fetch_want),
        .accept_i (ar_load),
        .gnt_o    (ar_gnt),
        .gnt_idx_o(ar_gnt_idx)
    );
  end else begin : gen_ar_single
    assign ar_gnt     = fetch_want;
    assign ar_gnt_idx = '0;
  end

  assign ar_load  = (!ar_valid_q || desc_ar_ready_i) && (|fetch_want);
  assign ar_issue = ar_load ? ar_gnt : '0;

  always_comb begin
    ar_d      = ar_q;
    ar_d.id   = {IDC_DESC, (AXI_ID_W - 2)'(ar_gnt_idx)};
    ar_d.addr = fetch_addr_q[ar_gnt_idx];
    ar_d.len  = AXI_LEN_W'((32'(fetch_n[ar_gnt_idx]) << BEAT_W) - 1);
    ar_d.size = AR_SIZE;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else if (ar_load) begin
      ar_valid_q <= 1'b1;
    end else if (desc_ar_ready_i) begin
      ar_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_load) begin
      ar_q <= ar_d;
    end
  end

  assign desc_ar_valid_o = ar_valid_q;
  assign desc_ar_o       = ar_q;

  // ---------------------------------------------------------------------------------------------
  // R capture: the beat is registered at the unit boundary (R reaches this unit from the AXI
  // port without a register), then written to its slot, so the slot decode and the buffer's
  // SECDED encoder start at a flop.
  // ---------------------------------------------------------------------------------------------
  assign desc_r_ready_o  = 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= desc_r_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (desc_r_valid_i) begin
      r_queue_q <= QW'(desc_r_i.id[AXI_ID_W-3:0]);
      r_resp_q  <= desc_r_i.resp;
      r_data_q  <= desc_r_data_i;
    end
  end

  assign r_queue     = r_queue_q;
  assign r_beat      = beat_q[r_queue];
  assign r_fill_slot = fill_ptr_q[r_queue][PF_W-1:0];
  assign r_first     = (r_beat == '0);
  assign r_last      = (r_beat == BEAT_W'(BEATS - 1));

  // First non-OKAY response among the descriptor's beats.
  always_comb begin
    r_resp_cur = r_first ? AXI_RESP_OKAY : resp_acc_q[r_queue];
    if (!r_resp_cur[1] && r_resp_q[1]) begin
      r_resp_cur = r_resp_q;
    end
  end

  assign buf_wr_valid_o = r_valid_q;
  assign buf_wr_slot_o  = SLOT_W'({r_queue, r_fill_slot});
  assign buf_wr_beat_o  = r_beat;
  assign buf_wr_data_o  = r_data_q;

  // ---------------------------------------------------------------------------------------------
  // Bypass. Beats 0 to BEATS-2 are also written into the assembly register; the run stays good
  // while only beats of one queue's descriptor arrive (a later beat of another queue would
  // overwrite a position; its beat 0 starts a new run) and no beat is written while an
  // injection may fire, so a descriptor that bypasses the buffer is the value written and the
  // word that takes a flip is always read back through the decoder. In the cycle of the last
  // beat's write the head of a queue with nothing buffered is that descriptor: from the
  // register and the last beat in r_data_q. Only flops feed head_byp_o (the grant path).
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    asm_queue_d = asm_queue_q;
    asm_ok_d    = asm_ok_q;
    if (r_valid_q) begin
      if (r_first) begin
        asm_queue_d = r_queue;
        asm_ok_d    = !buf_inj_open_i;
      end else if (r_queue != asm_queue_q || buf_inj_open_i) begin
        asm_ok_d = 1'b0;
      end
    end
    if (reset_i[asm_queue_q]) begin
      asm_ok_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      asm_queue_q <= '0;
      asm_ok_q    <= 1'b0;
    end else begin
      asm_queue_q <= asm_queue_d;
      asm_ok_q    <= asm_ok_d;
    end
  end

  for (genvar b = 0; b < BEATS - 1; b++) begin : gen_asm
    always_ff @(posedge clk_i) begin
      if (r_valid_q && (r_beat == BEAT_W'(b))) begin
        asm_data_q[b] <= r_data_q;
      end
    end
  end

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      buffered[q] = (fill_ptr_q[q] != rd_ptr_q[q]);
      head_byp_o[q] = byp_en_i && r_valid_q && (r_queue_q == QW'(q)) &&
                      (beat_q[q] == BEAT_W'(BEATS - 1)) && asm_ok_q && (asm_queue_q == QW'(q)) &&
                      !buf_inj_open_i && !buffered[q];
    end
  end

  assign byp_queue_o = r_queue_q;
  assign byp_desc_o  = hce_desc_t'({r_data_q, asm_data_q});

  // ---------------------------------------------------------------------------------------------
  // Pointer next state
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    fetch_ptr_d = fetch_ptr_q;
    alloc_ptr_d = alloc_ptr_q;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (reset_i[q]) begin
        fetch_ptr_d[q] = reset_ptr_i[q] & ring_mask(qcfg_i[q].sq_log2);
        alloc_ptr_d[q] = '0;
      end else if (ar_issue[q]) begin
        fetch_ptr_d[q] = (fetch_ptr_q[q] + RING_IDX_W'(fetch_n[q])) & ring_mask(qcfg_i[q].sq_log2);
        alloc_ptr_d[q] = alloc_ptr_q[q] + fetch_n[q];
      end
    end
  end

  always_comb begin
    rd_ptr_d = rd_ptr_q;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (reset_i[q]) begin
        rd_ptr_d[q] = '0;
      end else if (consume_i[q]) begin
        rd_ptr_d[q] = rd_ptr_q[q] + 1'b1;
      end
    end
  end

  always_comb begin
    fill_ptr_d   = fill_ptr_q;
    beat_d       = beat_q;
    resp_acc_d   = resp_acc_q;
    slot_resp_d  = slot_resp_q;
    slot_fence_d = slot_fence_q;
    if (r_valid_q) begin
      beat_d[r_queue]     = r_beat + 1'b1;
      resp_acc_d[r_queue] = r_resp_cur;
      // AXI leaves the data of an SLVERR or DECERR beat undefined: no FENCE from it.
      if (r_first) begin
        slot_fence_d[r_queue][r_fill_slot] = r_data_q[FENCE_BIT] && !r_resp_q[1];
      end
      if (r_last) begin
        slot_resp_d[r_queue][r_fill_slot] = r_resp_cur;
        fill_ptr_d[r_queue]               = fill_ptr_q[r_queue] + 1'b1;
      end
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (reset_i[q]) begin
        fill_ptr_d[q] = '0;
        beat_d[q]     = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_ptr_q  <= '0;
      alloc_ptr_q  <= '0;
      fill_ptr_q   <= '0;
      rd_ptr_q     <= '0;
      beat_q       <= '0;
      resp_acc_q   <= '0;
      slot_resp_q  <= '0;
      slot_fence_q <= '0;
      issued_q     <= '0;
    end else begin
      fetch_ptr_q  <= fetch_ptr_d;
      alloc_ptr_q  <= alloc_ptr_d;
      fill_ptr_q   <= fill_ptr_d;
      rd_ptr_q     <= rd_ptr_d;
      beat_q       <= beat_d;
      resp_acc_q   <= resp_acc_d;
      slot_resp_q  <= slot_resp_d;
      slot_fence_q <= slot_fence_d;
      issued_q     <= ar_issue | reset_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Head of each queue
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic [PF_W-1:0] head;
      head            = rd_ptr_q[q][PF_W-1:0];
      head_valid_o[q] = buffered[q] || head_byp_o[q];
      // Beat 0 of a bypassed descriptor was written earlier, so its FENCE flag is in the slot.
      head_fence_o[q] = slot_fence_q[q][head];
      head_resp_o[q]  = head_byp_o[q] ? r_resp_cur : slot_resp_q[q][head];
      head_slot_o[q]  = SLOT_W'({QW'(q), head});
      fetch_busy_o[q] = (alloc_ptr_q[q] != fill_ptr_q[q]);
    end
  end

endmodule
