// hce_qm: queue manager (aclk). NUM_QUEUES submission/completion ring pairs in memory.
// Function : hce_qm_fetch prefetches up to PREFETCH_PER_QUEUE descriptors per queue (one burst
//            per contiguous run, never across 4 KiB) into hce_qm_desc_buf (SECDED, one bank per
//            beat); hce_qm_queue keeps per-queue head, HALT, abort and CQ-reservation state;
//            hce_qm_launch grants queues by weighted round-robin, validates the descriptor
//            and sends it to the engine as a job or to the completion writer as a direct
//            completion (DESC_INVALID, DESC_BUS, DESC_ECC, ABORTED). An abort also asks the
//            engine (eng_abort_*) to end running jobs of the aborted queues; from the cycle after
//            the abort no job of the queue leaves the launch stage.
// Latency  : new SQ tail to AR valid 1 cycle; last R beat to job_o 2 cycles when the
//            descriptor bypasses the buffer (R register; buffer write, grant and decode from the
//            fetch's assembly register into the launch FIFO), else 5 cycles (R register, buffer
//            write, grant, 2-cycle buffer read into the launch FIFO).
// Handshake: valid/ready on desc_ar, desc_r (always ready), job, dcpl and eng_abort, payload
//            held until the transfer; jt_wr_* pulses with the job transfer; CSR and completion-
//            writer inputs are pulses. The completion writer moves cq_tail_i no later than the
//            matching cw_cpl_done pulse.
module hce_qm
  import hce_pkg::*;
#(
    parameter int unsigned NUM_QUEUES         = 8,
    parameter int unsigned NUM_CONTEXTS       = 64,
    parameter int unsigned NUM_KEYS           = 16,
    parameter int unsigned AXI_DATA_W         = 128,
    parameter int unsigned PREFETCH_PER_QUEUE = 4,
    parameter int unsigned DISPATCH_WINDOW    = 16,
    parameter bit          VERIFY             = 0,    // recomputation: vfy bit and placement stamp
    parameter bit          MASKED_KECCAK      = 0,    // descriptor flag masked legal (Keccak)
    parameter bit          INLINE_EN          = 0     // inline job offer as a WRR requester
) (
    input  logic                             clk_i,                            // aclk
    input  logic                             rst_ni,                           // reset
    // From the CSR block
    input  hce_qcfg_t                        qcfg_i             [NUM_QUEUES],  // config
    input  hce_vfy_cfg_t                     vfy_cfg_i,                        // VERIFY_*
    input  logic            [NUM_QUEUES-1:0] sq_tail_wr_i,                     // doorbell
    input  logic            [NUM_QUEUES-1:0] cq_head_wr_i,                     // CQ head
    input  logic            [NUM_QUEUES-1:0] restart_i,                        // restart
    input  logic            [NUM_QUEUES-1:0] abort_i,                          // abort
    input  logic                             eng_enable_i,                     // enable
    // To the CSR block
    output logic            [RING_IDX_W-1:0] sq_head_o          [NUM_QUEUES],  // SQ head
    output logic            [NUM_QUEUES-1:0] halted_o,                         // halted
    output logic            [           7:0] inflight_o         [NUM_QUEUES],  // records due
    output logic                             idle_o,                           // idle
    // Descriptor reads (AXI port mux, class IDC_DESC)
    output logic                             desc_ar_valid_o,                  // AR valid
    input  logic                             desc_ar_ready_i,                  // AR ready
    output hce_axi_ax_t                      desc_ar_o,                        // AR
    input  logic                             desc_r_valid_i,                   // R valid
    output logic                             desc_r_ready_o,                   // R ready
    input  hce_axi_r_t                       desc_r_i,                         // R info
    input  logic            [AXI_DATA_W-1:0] desc_r_data_i,                    // R data
    // Job out (job async FIFO)
    output logic                             job_valid_o,                      // valid
    input  logic                             job_ready_i,                      // ready
    output hce_job_t                         job_o,                            // job
    // Job table write (completion writer)
    output logic                             jt_wr_valid_o,                    // write
    output logic            [  JOB_ID_W-1:0] jt_wr_job_id_o,                   // index
    output hce_jt_entry_t                    jt_wr_entry_o,                    // entry
    // Direct completions (completion writer)
    output logic                             dcpl_valid_o,                     // valid
    input  logic                             dcpl_ready_i,                     // ready
    output hce_direct_cpl_t                  dcpl_o,                           // record
    // From the completion writer
    input  logic                             cw_job_free_valid_i,              // id free
    input  logic            [  JOB_ID_W-1:0] cw_job_free_id_i,                 // id
    input  logic                             cw_cpl_done_valid_i,              // released
    input  logic            [     QID_W-1:0] cw_cpl_done_queue_i,              // queue
    input  logic                             cw_err_valid_i,                   // non-OK
    input  logic            [     QID_W-1:0] cw_err_queue_i,                   // queue
    input  logic                             cw_halt_valid_i,                  // failed
    input  logic            [     QID_W-1:0] cw_halt_queue_i,                  // queue
    input  logic            [RING_IDX_W-1:0] cq_tail_i          [NUM_QUEUES],  // CQ tails
    // Engine abort (crossed to the dispatcher)
    output logic                             eng_abort_valid_o,                // valid
    input  logic                             eng_abort_ready_i,                // ready
    output logic            [NUM_QUEUES-1:0] eng_abort_mask_o,                 // queues
    // RAS: descriptor prefetch buffer
    output hce_ecc_evt_t                     evt_o,                            // event
    input  hce_ecc_inj_t                     inj_i,                            // inject
    output logic                             inj_fired_o,                      // fired
    input  hce_scrub_ctrl_t                  scrub_i,                          // scrub
    output logic                             scrub_uncorr_o,                   // scrub found
    output logic            [          15:0] scrub_uncorr_addr_o,              // its word
    // Inline job offer (INLINE_EN, doc/units/inline.rst, Job creation) and its table fields
    input  logic                             inl_valid_i,                      // offered
    output logic                             inl_ready_o,                      // granted
    input  logic            [           7:0] inl_weight_i,                     // WRR weight
    input  logic            [     QID_W-1:0] inl_queue_i,                      // bound queue
    input  logic            [           4:0] inl_pkt_i,                        // packet
    input  logic            [     LEN_W-1:0] inl_out_len_i,                    // output bytes
    input  hce_desc_t                        inl_desc_i,                       // job fields
    output logic                             jt_wr_inl_o,                      // inline job
    output logic            [           4:0] jt_wr_pkt_o                       // its packet
);

  localparam int unsigned SLOT_W = $clog2(NUM_QUEUES * PREFETCH_PER_QUEUE);
  localparam int unsigned BEATS = DESC_W / AXI_DATA_W;
  localparam int unsigned BEAT_W = $clog2(BEATS);
  localparam int unsigned LAUNCH_DEPTH = 4;  // launch-stage entries (hce_qm_launch credits)
  localparam int unsigned QW = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1;

  if (NUM_QUEUES < 1 || NUM_QUEUES > MAX_QUEUES) begin : gen_err_queues
    $error("hce_qm: NUM_QUEUES must be 1 to 8");
  end
  if (NUM_CONTEXTS < 4 || NUM_CONTEXTS > MAX_CONTEXTS) begin : gen_err_contexts
    $error("hce_qm: NUM_CONTEXTS must be 4 to 64");
  end
  if (NUM_KEYS < 2 || NUM_KEYS > MAX_KEYS) begin : gen_err_keys
    $error("hce_qm: NUM_KEYS must be 2 to 16");
  end
  if (AXI_DATA_W != 64 && AXI_DATA_W != 128) begin : gen_err_data_w
    $error("hce_qm: AXI_DATA_W must be 64 or 128");
  end
  if (PREFETCH_PER_QUEUE != 4) begin : gen_err_prefetch
    $error("hce_qm: PREFETCH_PER_QUEUE must be 4");
  end
  if (DISPATCH_WINDOW < 4 || DISPATCH_WINDOW > MAX_WINDOW) begin : gen_err_window
    $error("hce_qm: DISPATCH_WINDOW must be 4 to 16");
  end

  // Per-queue arrays inside the unit are packed; the ports are arrays of queues
  hce_qcfg_t [NUM_QUEUES-1:0]                 qcfg;
  logic      [NUM_QUEUES-1:0]                 q_vfy_policy;  // QREG_CTRL[2] per queue
  logic      [NUM_QUEUES-1:0][RING_IDX_W-1:0] sq_head;
  logic      [NUM_QUEUES-1:0][RING_IDX_W-1:0] grant_ptr;
  // Queue state
  logic      [NUM_QUEUES-1:0]                 q_req;
  logic      [NUM_QUEUES-1:0]                 q_fetch_en;
  logic      [NUM_QUEUES-1:0][RING_IDX_W-1:0] q_fetch_limit;
  logic      [NUM_QUEUES-1:0]                 q_fetch_reset;
  logic      [NUM_QUEUES-1:0][RING_IDX_W-1:0] q_fetch_reset_ptr;
  logic      [NUM_QUEUES-1:0]                 q_mark_conv;
  logic      [NUM_QUEUES-1:0]                 q_mark_drop;
  logic      [NUM_QUEUES-1:0]                 q_aborting;
  logic      [NUM_QUEUES-1:0]                 q_idle;
  logic      [NUM_QUEUES-1:0][           7:0] q_weight;
  // Fetch
  logic      [NUM_QUEUES-1:0]                 fetch_busy;
  logic      [NUM_QUEUES-1:0]                 head_valid;
  logic      [NUM_QUEUES-1:0]                 head_fence;
  logic      [NUM_QUEUES-1:0][           1:0] head_resp;
  logic      [NUM_QUEUES-1:0][    SLOT_W-1:0] head_slot;
  logic                                       byp_en;
  logic      [NUM_QUEUES-1:0]                 head_byp;
  logic      [        QW-1:0]                 byp_queue;
  hce_desc_t                                  byp_desc;
  logic                                       buf_inj_open;
  logic                                       buf_wr_valid;
  logic      [    SLOT_W-1:0]                 buf_wr_slot;
  logic      [    BEAT_W-1:0]                 buf_wr_beat;
  logic      [AXI_DATA_W-1:0]                 buf_wr_data;
  // Launch
  logic      [NUM_QUEUES-1:0]                 grant;
  logic      [NUM_QUEUES-1:0]                 pop;
  logic      [NUM_QUEUES-1:0]                 pop_counted;
  logic      [NUM_QUEUES-1:0]                 pop_conv;
  logic      [NUM_QUEUES-1:0]                 pop_drop;
  logic      [NUM_QUEUES-1:0]                 lock_plain;
  logic      [NUM_QUEUES-1:0]                 desc_err;
  logic                                       launch_busy;
  logic                                       buf_rd_en;
  logic      [    SLOT_W-1:0]                 buf_rd_slot;
  logic                                       buf_rd_valid;
  hce_desc_t                                  buf_rd_desc;
  logic                                       buf_rd_uncorr;
  // Completion-writer pulses decoded per queue
  logic      [NUM_QUEUES-1:0]                 cw_err;
  logic      [NUM_QUEUES-1:0]                 cw_halt;
  logic      [NUM_QUEUES-1:0]                 cw_cpl_done;
  // Engine abort
  logic      [NUM_QUEUES-1:0]                 abort_pend_q;
  logic      [NUM_QUEUES-1:0]                 abort_pend_d;
  logic                                       eng_abort_valid_q;
  logic      [NUM_QUEUES-1:0]                 eng_abort_mask_q;
  logic                                       eng_abort_load;
  logic                                       idle_q;

  always_comb begin
    cw_err      = '0;
    cw_halt     = '0;
    cw_cpl_done = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      cw_err[q]      = cw_err_valid_i && (cw_err_queue_i == QID_W'(q));
      cw_halt[q]     = cw_halt_valid_i && (cw_halt_queue_i == QID_W'(q));
      cw_cpl_done[q] = cw_cpl_done_valid_i && (cw_cpl_done_queue_i == QID_W'(q));
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Per-queue state
  // ---------------------------------------------------------------------------------------------
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : gen_queue
    assign qcfg[q]         = qcfg_i[q];
    assign q_vfy_policy[q] = qcfg_i[q].verify;
    assign sq_head_o[q]    = sq_head[q];
    assign q_weight[q]     = qcfg_i[q].weight;

    hce_qm_queue #(
        .STAGE_DEPTH(LAUNCH_DEPTH)
    ) u_queue (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .qcfg_i           (qcfg_i[q]),
        .eng_enable_i     (eng_enable_i),
        .cq_head_wr_i     (cq_head_wr_i[q]),
        .restart_i        (restart_i[q]),
        .abort_i          (abort_i[q]),
        .cw_err_i         (cw_err[q]),
        .cw_halt_i        (cw_halt[q]),
        .cw_cpl_done_i    (cw_cpl_done[q]),
        .cq_tail_i        (cq_tail_i[q]),
        .fetch_busy_i     (fetch_busy[q]),
        .head_valid_i     (head_valid[q]),
        .head_fence_i     (head_fence[q]),
        .fetch_en_o       (q_fetch_en[q]),
        .fetch_limit_o    (q_fetch_limit[q]),
        .fetch_reset_o    (q_fetch_reset[q]),
        .fetch_reset_ptr_o(q_fetch_reset_ptr[q]),
        .grant_i          (grant[q]),
        .pop_i            (pop[q]),
        .pop_counted_i    (pop_counted[q]),
        .pop_conv_i       (pop_conv[q]),
        .pop_drop_i       (pop_drop[q]),
        .lock_plain_i     (lock_plain[q]),
        .desc_err_i       (desc_err[q]),
        .req_o            (q_req[q]),
        .grant_ptr_o      (grant_ptr[q]),
        .aborting_o       (q_aborting[q]),
        .mark_conv_o      (q_mark_conv[q]),
        .mark_drop_o      (q_mark_drop[q]),
        .sq_head_o        (sq_head[q]),
        .halted_o         (halted_o[q]),
        .inflight_o       (inflight_o[q]),
        .idle_o           (q_idle[q])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // Prefetch and buffer
  // ---------------------------------------------------------------------------------------------
  hce_qm_fetch #(
      .NUM_QUEUES        (NUM_QUEUES),
      .PREFETCH_PER_QUEUE(PREFETCH_PER_QUEUE),
      .AXI_DATA_W        (AXI_DATA_W)
  ) u_fetch (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .qcfg_i         (qcfg),
      .fetch_en_i     (q_fetch_en),
      .fetch_limit_i  (q_fetch_limit),
      .reset_i        (q_fetch_reset),
      .reset_ptr_i    (q_fetch_reset_ptr),
      .fetch_busy_o   (fetch_busy),
      .consume_i      (grant),
      .head_valid_o   (head_valid),
      .head_fence_o   (head_fence),
      .head_resp_o    (head_resp),
      .head_slot_o    (head_slot),
      .byp_en_i       (byp_en),
      .head_byp_o     (head_byp),
      .byp_queue_o    (byp_queue),
      .byp_desc_o     (byp_desc),
      .desc_ar_valid_o(desc_ar_valid_o),
      .desc_ar_ready_i(desc_ar_ready_i),
      .desc_ar_o      (desc_ar_o),
      .desc_r_valid_i (desc_r_valid_i),
      .desc_r_ready_o (desc_r_ready_o),
      .desc_r_i       (desc_r_i),
      .desc_r_data_i  (desc_r_data_i),
      .buf_wr_valid_o (buf_wr_valid),
      .buf_wr_slot_o  (buf_wr_slot),
      .buf_wr_beat_o  (buf_wr_beat),
      .buf_wr_data_o  (buf_wr_data),
      .buf_inj_open_i (buf_inj_open)
  );

  hce_qm_desc_buf #(
      .NUM_QUEUES        (NUM_QUEUES),
      .PREFETCH_PER_QUEUE(PREFETCH_PER_QUEUE),
      .AXI_DATA_W        (AXI_DATA_W)
  ) u_desc_buf (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .wr_valid_i         (buf_wr_valid),
      .wr_slot_i          (buf_wr_slot),
      .wr_beat_i          (buf_wr_beat),
      .wr_data_i          (buf_wr_data),
      .rd_en_i            (buf_rd_en),
      .rd_slot_i          (buf_rd_slot),
      .rd_valid_o         (buf_rd_valid),
      .rd_desc_o          (buf_rd_desc),
      .rd_uncorr_o        (buf_rd_uncorr),
      .inj_i              (inj_i),
      .inj_fired_o        (inj_fired_o),
      .inj_open_o         (buf_inj_open),
      .evt_o              (evt_o),
      .scrub_i            (scrub_i),
      .scrub_uncorr_o     (scrub_uncorr_o),
      .scrub_uncorr_addr_o(scrub_uncorr_addr_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Arbitration, decode and launch
  // ---------------------------------------------------------------------------------------------
  hce_qm_launch #(
      .VERIFY            (VERIFY),
      .MASKED_KECCAK     (MASKED_KECCAK),
      .INLINE_EN         (INLINE_EN),
      .NUM_QUEUES        (NUM_QUEUES),
      .NUM_CONTEXTS      (NUM_CONTEXTS),
      .NUM_KEYS          (NUM_KEYS),
      .PREFETCH_PER_QUEUE(PREFETCH_PER_QUEUE),
      .DISPATCH_WINDOW   (DISPATCH_WINDOW),
      .OUT_DEPTH         (LAUNCH_DEPTH)
  ) u_launch (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .weight_i           (q_weight),
      .vfy_policy_i       (q_vfy_policy),
      .vfy_cfg_i          (vfy_cfg_i),
      .req_i              (q_req),
      .aborting_i         (q_aborting),
      .head_resp_i        (head_resp),
      .head_slot_i        (head_slot),
      .head_byp_i         (head_byp),
      .byp_queue_i        (byp_queue),
      .byp_desc_i         (byp_desc),
      .byp_en_o           (byp_en),
      .grant_ptr_i        (grant_ptr),
      .mark_conv_i        (q_mark_conv),
      .mark_drop_i        (q_mark_drop),
      .grant_o            (grant),
      .pop_o              (pop),
      .pop_counted_o      (pop_counted),
      .pop_conv_o         (pop_conv),
      .pop_drop_o         (pop_drop),
      .lock_plain_o       (lock_plain),
      .desc_err_o         (desc_err),
      .busy_o             (launch_busy),
      .buf_rd_en_o        (buf_rd_en),
      .buf_rd_slot_o      (buf_rd_slot),
      .buf_rd_valid_i     (buf_rd_valid),
      .buf_rd_desc_i      (buf_rd_desc),
      .buf_rd_uncorr_i    (buf_rd_uncorr),
      .job_valid_o        (job_valid_o),
      .job_ready_i        (job_ready_i),
      .job_o              (job_o),
      .jt_wr_valid_o      (jt_wr_valid_o),
      .jt_wr_job_id_o     (jt_wr_job_id_o),
      .jt_wr_entry_o      (jt_wr_entry_o),
      .dcpl_valid_o       (dcpl_valid_o),
      .dcpl_ready_i       (dcpl_ready_i),
      .dcpl_o             (dcpl_o),
      .cw_job_free_valid_i(cw_job_free_valid_i),
      .cw_job_free_id_i   (cw_job_free_id_i),
      .inl_valid_i        (inl_valid_i && eng_enable_i),
      .inl_ready_o        (inl_ready_o),
      .inl_weight_i       (inl_weight_i),
      .inl_queue_i        (inl_queue_i),
      .inl_pkt_i          (inl_pkt_i),
      .inl_out_len_i      (inl_out_len_i),
      .inl_desc_i         (inl_desc_i),
      .jt_wr_inl_o        (jt_wr_inl_o),
      .jt_wr_pkt_o        (jt_wr_pkt_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Engine abort. The abort marks the queue's launch-stage entries ABORTED in its own cycle; a
  // job of the queue already offered on job_o is not withdrawn and leaves later, so the request
  // waits until no job of an aborting queue is offered: every job of the queue that reaches the
  // engine then left the queue manager before the request, and the abort finds it.
  // ---------------------------------------------------------------------------------------------
  logic abort_job_held;

  assign abort_job_held = job_valid_o && abort_pend_q[QW'(job_o.queue)];
  assign eng_abort_load = !eng_abort_valid_q && (abort_pend_q != '0) && !abort_job_held;

  always_comb begin
    abort_pend_d = abort_pend_q;
    if (eng_abort_load) begin
      abort_pend_d = '0;
    end
    abort_pend_d = abort_pend_d | abort_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_pend_q      <= '0;
      eng_abort_valid_q <= 1'b0;
      eng_abort_mask_q  <= '0;
      idle_q            <= 1'b1;
    end else begin
      abort_pend_q <= abort_pend_d;
      if (eng_abort_load) begin
        eng_abort_valid_q <= 1'b1;
        eng_abort_mask_q  <= abort_pend_q;
      end else if (eng_abort_ready_i) begin
        eng_abort_valid_q <= 1'b0;
      end
      idle_q <= (&q_idle) && !launch_busy && (abort_pend_q == '0) && !eng_abort_valid_q;
    end
  end

  assign eng_abort_valid_o = eng_abort_valid_q;
  assign eng_abort_mask_o  = eng_abort_mask_q;
  assign idle_o            = idle_q;

endmodule
