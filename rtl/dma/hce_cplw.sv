// hce_cplw: completion writer: 16-byte completion records into the completion rings.
// Function : takes job completions from the write DMA (sent after every data BRESP of the job)
//            and direct completions from the queue manager, round robin, and writes each as an
//            hce_cpl_t at the queue's issue pointer (one beat at 128-bit data, two at 64-bit)
//            with that pass's phase bit. Up to CPL_PER_QUEUE records of a queue and
//            CPL_OUTSTANDING in all wait for their BRESP; the records of a queue share its AWID,
//            so their BRESPs return in issue order and the CQ tail moves by one on each OKAY
//            BRESP. On a BRESP: cq_irq when asked, job id and CQ reservation released, cw_err and
//            an error-log record for a non-OK status. SLVERR/DECERR closes the queue's CQ: the
//            tail stays, cw_halt pulses, and every later record of the queue (issued or not) is
//            released without a write and logged as a record-write error. A QCMD restart
//            (restart_i) reopens it at the tail with the tail's phase, a re-enable at entry 0
//            with phase 1, each once the queue's records in flight have their BRESPs.
// Latency  : a completion is the AW request (to the port mux, which registers it) in the cycle
//            it is offered, its first W beat with it; the queue's next record can follow in the
//            next cycle; BRESP to cq_tail and pulses 1 cycle.
// Handshake: valid/ready on both completion inputs, AW, W, B and err_rec; b_ready_o is low while
//            an error record is due and the error-record register is full, while the second
//            record of a pair is pending and in a cycle that releases a completion of a closed
//            queue. The cw_* and cq_irq_o outputs are single-cycle pulses without ready.
module hce_cplw
  import hce_pkg::*;
  import hce_dma_pkg::*;
#(
    parameter int unsigned AXI_DATA_W = 128,
    parameter int unsigned NUM_QUEUES = 8,
    parameter int unsigned DISPATCH_WINDOW = 16,
    localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8
) (
    input logic clk_i,  // aclk
    input logic rst_ni,  // aclk reset, active low
    // Completions
    input logic job_cpl_valid_i,  // job completion from the write DMA
    output logic job_cpl_ready_o,  // taken
    input hce_job_cpl_t job_cpl_i,  // completion
    input logic dcpl_valid_i,  // direct completion from the QM
    output logic dcpl_ready_o,  // taken
    input hce_direct_cpl_t dcpl_i,  // completion
    // Queue configuration
    input hce_qcfg_t qcfg_i[NUM_QUEUES],  // cq_base, cq_log2, enable
    input logic [NUM_QUEUES-1:0] restart_i,  // QCMD restart pulse: reopen a closed CQ
    // AXI write, completion class (index = queue)
    output logic aw_valid_o,  // record write request
    input logic aw_ready_i,  // accepted
    output hce_axi_ax_t aw_o,  // request
    output logic w_valid_o,  // record beat offered
    input logic w_ready_i,  // accepted
    output logic [AXI_DATA_W-1:0] w_data_o,  // record bytes
    output logic [BEAT_BYTES-1:0] w_strb_o,  // all ones
    output logic w_last_o,  // last beat of the record
    input logic b_valid_i,  // write response
    output logic b_ready_o,  // taken
    input hce_axi_b_t b_i,  // id, resp
    // Ring state and events to the queue manager and CSR block
    output logic [RING_IDX_W-1:0] cq_tail_o[NUM_QUEUES],  // CQ producer index
    output logic cw_job_free_valid_o,  // job id reusable
    output logic [JOB_ID_W-1:0] cw_job_free_id_o,  // the job id
    output logic cw_cpl_done_valid_o,  // one CQ reservation released
    output logic [QID_W-1:0] cw_cpl_done_queue_o,  // its queue
    output logic cw_err_valid_o,  // non-OK completion written
    output logic [QID_W-1:0] cw_err_queue_o,  // its queue
    output logic cw_halt_valid_o,  // record write failed: halt
    output logic [QID_W-1:0] cw_halt_queue_o,  // its queue
    output logic [NUM_QUEUES-1:0] cq_irq_o,  // completion interrupt pulse
    // Error log
    output logic err_rec_valid_o,  // error record offered
    input logic err_rec_ready_i,  // taken
    output hce_err_rec_t err_rec_o  // record
);

  localparam int unsigned BEAT_LOG2 = $clog2(BEAT_BYTES);
  localparam int unsigned REC_BEATS = CPL_W / AXI_DATA_W;  // 1 or 2
  localparam int unsigned QIDX_W = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1;
  localparam logic [15:0] DETAIL_RECORD_WRITE = 16'hFFFF;

  if (AXI_DATA_W != 64 && AXI_DATA_W != 128) begin : gen_err_data_w
    $error("hce_cplw: AXI_DATA_W must be 64 or 128");
  end
  if (NUM_QUEUES < 1 || NUM_QUEUES > MAX_QUEUES) begin : gen_err_queues
    $error("hce_cplw: NUM_QUEUES must be 1..8");
  end
  if (DISPATCH_WINDOW < 4 || DISPATCH_WINDOW > MAX_WINDOW) begin : gen_err_window
    $error("hce_cplw: DISPATCH_WINDOW must be 4..16");
  end

  localparam int unsigned TBL_N = CPL_OUTSTANDING;
  localparam int unsigned TBL_W = $clog2(TBL_N);

  // Completion record in flight, kept in the record table for its BRESP.
  typedef struct packed {
    logic                is_job;
    logic [JOB_ID_W-1:0] job_id;
    logic                irq;
    hce_status_e         status;
    logic [15:0]         sq_idx;
    logic [TAG_W-1:0]    tag;
    logic [15:0]         detail;
  } rec_info_t;

  // ---------------------------------------------------------------------------------------------
  // Source selection. A queue takes a record while it has room for one more in flight and the
  // record table has a free entry; a closed queue's completion is released without a write.
  // ---------------------------------------------------------------------------------------------
  logic [NUM_QUEUES-1:0] reinit_q;  // the queue was disabled: its ring restarts at the enable
  logic [NUM_QUEUES-1:0] reinit;  // the ring state returns to entry 0, phase 1 in this cycle
  logic [NUM_QUEUES-1:0] closed_q;  // a record write failed: nothing is written until reopened
  logic [NUM_QUEUES-1:0] reopen_q;  // a restart of the closed queue waits for its BRESPs
  logic [NUM_QUEUES-1:0] reopen;  // the issue pointer returns to the tail in this cycle
  logic [NUM_QUEUES-1:0] tph_q;  // phase of the entry at the tail
  logic [NUM_QUEUES-1:0] q_room;  // fewer than CPL_PER_QUEUE records of the queue in flight
  logic [NUM_QUEUES-1:0] q_busy;  // a record of the queue is in flight
  logic [NUM_QUEUES-1:0] q_open;  // a completion of the queue may be chosen
  logic [RING_IDX_W-1:0] tail_q[NUM_QUEUES];  // CQ tail: entries before it are in memory
  logic [RING_IDX_W-1:0] iss_q[NUM_QUEUES];  // issue pointer: entry of the next record
  logic [NUM_QUEUES-1:0] iph_q;  // phase of the entry at the issue pointer
  logic [ADDR_W-1:0] rec_addr_q[NUM_QUEUES];  // cq_base + iss_q * 16
  logic [TBL_W-1:0] ord_head[NUM_QUEUES];  // table entry of the queue's oldest record

  logic [TBL_N-1:0] tbl_free_q;
  rec_info_t tbl_q[TBL_N];
  logic [TBL_W-1:0] tbl_alloc;
  logic tbl_any_free;

  logic [QIDX_W-1:0] jc_queue;
  logic [QIDX_W-1:0] dc_queue;
  logic [1:0] src_req;
  logic [1:0] src_gnt;
  logic arb_idx;
  logic src_idx;
  logic hold_q;  // the AW request waits for aw_ready_i: its source is frozen
  logic hold_idx_q;
  logic [QIDX_W-1:0] hold_queue_q;  // queue of the frozen request
  logic take;  // record AW taken
  logic drop;  // completion of a closed queue released without a write
  logic sel_closed;
  logic [QIDX_W-1:0] sel_queue;
  rec_info_t sel_info;
  logic [LEN_W-1:0] sel_out_bytes;
  logic wq_ready;
  logic ev_ready;  // the event stage can take a completion release this cycle

  assign jc_queue = QIDX_W'(job_cpl_i.cpl.queue);
  assign dc_queue = QIDX_W'(dcpl_i.queue);

  always_comb begin
    tbl_alloc = '0;
    for (int e = TBL_N - 1; e >= 0; e--) begin
      if (tbl_free_q[e]) begin
        tbl_alloc = TBL_W'(e);
      end
    end
  end

  assign tbl_any_free = |tbl_free_q;

  // A disabled queue is never closed to its completions (they would hold back every other
  // queue's behind them in the write DMA and the queue manager); only its limit of records in
  // flight and the ring restart at its enable hold it.
  assign q_open       = ~reinit & ~reopen & (closed_q | (q_room & {NUM_QUEUES{tbl_any_free}}));
  assign src_req[0]   = job_cpl_valid_i && q_open[jc_queue];
  assign src_req[1]   = dcpl_valid_i && q_open[dc_queue];

  hce_rr_arb #(
      .N(2)
  ) u_src_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (src_req),
      .accept_i ((aw_valid_o && !hold_q) || drop),
      .gnt_o    (src_gnt),
      .gnt_idx_o(arb_idx)
  );

  // The chosen completion is the AW request itself (the port mux registers AW). While it waits,
  // its source stays chosen: its sender holds it, and only a take uses room, a table entry or
  // the W FIFO, so the request and its payload stay stable. An offered AW of a queue that closes
  // meanwhile is not withdrawn; its BRESP is then handled as failed.
  assign src_idx         = hold_q ? hold_idx_q : arb_idx;
  assign sel_closed      = closed_q[sel_queue];
  assign aw_valid_o      = src_req[src_idx] && (hold_q || !sel_closed) && wq_ready;
  assign take            = aw_valid_o && aw_ready_i;
  assign drop            = src_req[src_idx] && !hold_q && sel_closed && ev_ready;

  assign job_cpl_ready_o = (take || drop) && (src_idx == 1'b0);
  assign dcpl_ready_o    = (take || drop) && (src_idx == 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q       <= 1'b0;
      hold_idx_q   <= 1'b0;
      hold_queue_q <= '0;
    end else begin
      hold_q       <= aw_valid_o && !aw_ready_i;
      hold_idx_q   <= src_idx;
      hold_queue_q <= sel_queue;
    end
  end

  always_comb begin
    if (src_idx == 1'b0) begin
      sel_queue       = jc_queue;
      sel_info.is_job = 1'b1;
      sel_info.job_id = job_cpl_i.job_id;
      sel_info.irq    = job_cpl_i.irq;
      sel_info.status = job_cpl_i.cpl.status;
      sel_info.sq_idx = job_cpl_i.cpl.sq_idx;
      sel_info.tag    = job_cpl_i.cpl.tag;
      sel_info.detail = job_cpl_i.cpl.detail;
      sel_out_bytes   = job_cpl_i.out_bytes;
    end else begin
      sel_queue       = dc_queue;
      sel_info.is_job = 1'b0;
      sel_info.job_id = '0;
      // A direct completion is always an error whose descriptor may be unreadable (DESC_BUS,
      // DESC_ECC), so its irq flag cannot be trusted: it always raises the CQ interrupt.
      sel_info.irq    = 1'b1;
      sel_info.status = dcpl_i.status;
      sel_info.sq_idx = dcpl_i.sq_idx;
      sel_info.tag    = dcpl_i.tag;
      sel_info.detail = dcpl_i.detail;
      sel_out_bytes   = '0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Record, AW and W. The record's first W beat is offered with its AW while no older record
  // waits for its W beats; the port mux takes it only together with (or after) the AW, so a
  // beat taken from here always belongs to the AW taken in the same cycle. A record whose AW is
  // taken enters the W FIFO unless its only beat left in that cycle.
  // ---------------------------------------------------------------------------------------------
  hce_cpl_t sel_rec;
  hce_cpl_t w_rec;
  logic     wq_valid;
  logic     wq_push;
  logic     w_direct;
  logic     w_fire;
  hce_cpl_t wq_rec;

  always_comb begin
    sel_rec.rsvd      = '0;
    sel_rec.detail    = sel_info.detail;
    sel_rec.out_bytes = sel_out_bytes;
    sel_rec.rsvd_b7   = '0;
    sel_rec.phase     = iph_q[sel_queue];
    sel_rec.status    = sel_info.status;
    sel_rec.sq_idx    = sel_info.sq_idx;
    sel_rec.tag       = sel_info.tag;
  end

  always_comb begin
    aw_o.id   = {IDC_DESC, SLOT_IDX_W'(sel_queue)};
    aw_o.addr = {rec_addr_q[sel_queue][ADDR_W-1:BEAT_LOG2], BEAT_LOG2'(0)};
    aw_o.len  = AXI_LEN_W'(REC_BEATS - 1);
    aw_o.size = 3'(BEAT_LOG2);
  end

  assign w_direct = !wq_valid && aw_valid_o;
  assign w_rec    = wq_valid ? wq_rec : sel_rec;
  assign wq_push  = take && !(w_direct && w_fire && w_last_o);

  hce_sync_fifo #(
      .WIDTH($bits(hce_cpl_t)),
      .DEPTH(2)
  ) u_w_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (wq_push),
      .in_ready_o (wq_ready),
      .in_data_i  (sel_rec),
      .out_valid_o(wq_valid),
      .out_ready_i(w_fire && w_last_o && wq_valid),
      .out_data_o (wq_rec),
      .count_o    ()
  );

  assign w_valid_o = wq_valid || aw_valid_o;
  assign w_strb_o  = '1;
  assign w_fire    = w_valid_o && w_ready_i;

  if (REC_BEATS == 1) begin : gen_w_one
    assign w_data_o = AXI_DATA_W'(w_rec);
    assign w_last_o = 1'b1;
  end else begin : gen_w_two
    // The beat counter belongs to the W FIFO's head, or to the record offered directly; a
    // record whose first beat left directly enters the FIFO with the counter at its second.
    logic [CPL_W-1:0] rec_bits;
    logic             wbeat_q;  // 0: bytes 0-7, 1: bytes 8-15
    assign rec_bits = w_rec;
    assign w_data_o = wbeat_q ? rec_bits[CPL_W-1-:AXI_DATA_W] : rec_bits[AXI_DATA_W-1:0];
    assign w_last_o = wbeat_q;
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wbeat_q <= 1'b0;
      end else if (w_fire) begin
        wbeat_q <= ~wbeat_q;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Record table: a taken record's fields wait in the lowest free entry for its BRESP.
  // ---------------------------------------------------------------------------------------------
  logic [QIDX_W-1:0] b_queue;
  logic [ TBL_W-1:0] b_tbl;
  logic              b_fire;

  assign b_queue = QIDX_W'(b_i.id);
  assign b_tbl   = ord_head[b_queue];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tbl_free_q <= '1;
    end else begin
      if (take) begin
        tbl_free_q[tbl_alloc] <= 1'b0;
      end
      if (b_fire) begin
        tbl_free_q[b_tbl] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      tbl_q[tbl_alloc] <= sel_info;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Completion release: a record's BRESP, or a completion of a closed queue (never both in one
  // cycle: b_ready_o is low while a closed queue's completion is released). Ring update, events
  // and error records follow from it.
  // ---------------------------------------------------------------------------------------------
  logic                      ev_fire;
  logic         [QIDX_W-1:0] ev_queue;
  rec_info_t                 ev_info;
  logic                      ev_written;  // the record is in memory and counts in the ring
  logic                      ev_own;  // an error record of the completion's status is due
  logic                      ev_need;  // at least one error record is due
  logic                      b_ok;
  logic                      b_need;
  logic                      sec_pend_q;  // the record-write error record of a pair is due
  hce_err_rec_t              sec_rec_q;
  hce_err_rec_t              own_rec;
  hce_err_rec_t              mark_rec;
  logic                      err_push;
  hce_err_rec_t              err_push_rec;
  logic                      err_skid_ready;

  function automatic hce_ram_id_e ram_of_status(hce_status_e st);
    case (st)
      ST_DATA_ECC:     return RAM_RD_BUF;
      ST_DESC_ECC:     return RAM_DESC_BUF;
      ST_CTX_ECC:      return RAM_CTX;
      ST_KEY_ECC:      return RAM_KEY;
      ST_STACK_ECC:    return RAM_NODE_STACK;
      ST_STATE_PARITY: return RAM_STATE_BANK;
      default:         return RAM_NONE;
    endcase
  endfunction

  // A completion needs its own error record for a non-OK status and a record-write error
  // record when its record is not in memory; two records take two cycles of the error register.
  assign b_ok       = !b_i.resp[1] && !closed_q[b_queue];
  assign b_need     = !b_ok || (tbl_q[b_tbl].status != ST_OK);
  assign ev_ready   = !sec_pend_q && err_skid_ready;
  assign b_ready_o  = !drop && !sec_pend_q && (!b_need || err_skid_ready);
  assign b_fire     = b_valid_i && b_ready_o;

  assign ev_fire    = b_fire || drop;
  assign ev_queue   = drop ? sel_queue : b_queue;
  assign ev_info    = drop ? sel_info : tbl_q[b_tbl];
  assign ev_written = !drop && b_ok;
  assign ev_own     = (ev_info.status != ST_OK);
  assign ev_need    = ev_own || !ev_written;

  always_comb begin
    own_rec.status = ev_info.status;
    own_rec.queue = QID_W'(ev_queue);
    own_rec.sq_idx = ev_info.sq_idx;
    own_rec.tag = ev_info.tag;
    own_rec.ram = ram_of_status(ev_info.status);
    // A STATE_PARITY end by the cluster's midstate check names the midstate store.
    if ((ev_info.status == ST_STATE_PARITY) && ev_info.detail[DET_PAR_MID_BIT]) begin
      own_rec.ram = RAM_MIDSTATE;
    end
    own_rec.addr   = (ev_info.status == ST_STATE_PARITY) ?
        16'(ev_info.detail[DET_PAR_LANE_LSB+:STATE_IDX_W]) : ev_info.detail;
    mark_rec = own_rec;
    mark_rec.status = ST_WRITE_BUS;
    mark_rec.ram = RAM_NONE;
    mark_rec.addr = DETAIL_RECORD_WRITE;
  end

  assign err_push     = sec_pend_q || (ev_fire && ev_need);
  assign err_push_rec = sec_pend_q ? sec_rec_q : (ev_own ? own_rec : mark_rec);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sec_pend_q <= 1'b0;
    end else if (sec_pend_q) begin
      sec_pend_q <= !err_skid_ready;
    end else begin
      sec_pend_q <= ev_fire && ev_own && !ev_written;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!sec_pend_q && ev_fire) begin
      sec_rec_q <= mark_rec;
    end
  end

  hce_skid_buf #(
      .WIDTH($bits(hce_err_rec_t))
  ) u_err_reg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (err_push),
      .in_ready_o (err_skid_ready),
      .in_data_i  (err_push_rec),
      .out_valid_o(err_rec_valid_o),
      .out_ready_i(err_rec_ready_i),
      .out_data_o (err_rec_o)
  );

  // Per-queue ring state.
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : gen_queue
    logic                  q_take;
    logic                  q_bresp;
    logic                  q_ev;
    logic                  adv;
    logic                  fail;
    logic [RING_IDX_W-1:0] last_idx;
    logic                  q_held;
    logic                  ord_valid;

    assign q_take    = take && (sel_queue == QIDX_W'(q));
    assign q_held    = hold_q && (hold_queue_q == QIDX_W'(q));
    assign q_bresp   = b_fire && (b_queue == QIDX_W'(q));
    assign q_ev      = ev_fire && (ev_queue == QIDX_W'(q));
    assign adv       = q_ev && ev_written;
    assign fail      = q_bresp && b_i.resp[1];
    assign last_idx  = RING_IDX_W'((RING_IDX_W'(1) << qcfg_i[q].cq_log2) - RING_IDX_W'(1));
    assign q_busy[q] = ord_valid;
    // The ring restart at an enable and the reopen of a closed CQ at a QCMD restart wait for
    // the records in flight (they are all handled as failed while the CQ is closed, so none of
    // them moves the tail afterwards) and for an AW offer of the queue that is waiting for the
    // port mux (an offer is not withdrawn); either closes the queue for its cycle. The ring
    // restart wins: it also ends a pending reopen.
    assign reinit[q] = qcfg_i[q].enable && reinit_q[q] && !q_busy[q] && !q_held;
    assign reopen[q] = reopen_q[q] && !reinit_q[q] && !q_busy[q] && !q_held;

    // Table entries of the queue's records in flight, in issue order (= BRESP order).
    hce_sync_fifo #(
        .WIDTH(TBL_W),
        .DEPTH(CPL_PER_QUEUE)
    ) u_ord_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (q_take),
        .in_ready_o (q_room[q]),
        .in_data_i  (tbl_alloc),
        .out_valid_o(ord_valid),
        .out_ready_i(q_bresp),
        .out_data_o (ord_head[q]),
        .count_o    ()
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        reinit_q[q] <= 1'b1;
      end else if (!qcfg_i[q].enable) begin
        reinit_q[q] <= 1'b1;
      end else if (reinit[q]) begin
        reinit_q[q] <= 1'b0;
      end
    end

    // A restart reopens only a CQ that is closed when it is written; a failure whose BRESP is
    // still on its way closes the CQ afterwards and needs a restart of its own (the failure
    // halts the queue, so software restarts again).
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        closed_q[q] <= 1'b0;
        reopen_q[q] <= 1'b0;
      end else if (reinit[q] || reopen[q]) begin
        closed_q[q] <= 1'b0;
        reopen_q[q] <= 1'b0;
      end else begin
        if (fail) begin
          closed_q[q] <= 1'b1;
        end
        if (restart_i[q] && closed_q[q]) begin
          reopen_q[q] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tail_q[q] <= '0;
        tph_q[q]  <= 1'b1;
      end else if (reinit[q]) begin
        tail_q[q] <= '0;
        tph_q[q]  <= 1'b1;
      end else if (adv) begin
        tail_q[q] <= (tail_q[q] == last_idx) ? '0 : tail_q[q] + 1'b1;
        tph_q[q]  <= (tail_q[q] == last_idx) ? ~tph_q[q] : tph_q[q];
      end
    end

    // The issue pointer runs ahead of the tail by the records in flight; a reopen, which has
    // none in flight, sets it back to the tail (the failed record's entry) and its phase.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        iss_q[q] <= '0;
        iph_q[q] <= 1'b1;
      end else if (reinit[q]) begin
        iss_q[q] <= '0;
        iph_q[q] <= 1'b1;
      end else if (reopen[q]) begin
        iss_q[q] <= tail_q[q];
        iph_q[q] <= tph_q[q];
      end else if (q_take) begin
        iss_q[q] <= (iss_q[q] == last_idx) ? '0 : iss_q[q] + 1'b1;
        iph_q[q] <= (iss_q[q] == last_idx) ? ~iph_q[q] : iph_q[q];
      end
    end

    // Record address of the issue pointer: loaded with the ring base at the ring restart, with
    // the tail's entry address at a reopen (one 48-bit add, rare), and moved by one record (a
    // 48-bit increment of a flop) at each take, so takes can be back to back.
    always_ff @(posedge clk_i) begin
      if (reinit[q]) begin
        rec_addr_q[q] <= qcfg_i[q].cq_base;
      end else if (reopen[q]) begin
        rec_addr_q[q] <= qcfg_i[q].cq_base + (ADDR_W'(tail_q[q]) << $clog2(CPL_BYTES));
      end else if (q_take) begin
        rec_addr_q[q] <= (iss_q[q] == last_idx) ? qcfg_i[q].cq_base :
            rec_addr_q[q] + ADDR_W'(CPL_BYTES);
      end
    end

    assign cq_tail_o[q] = tail_q[q];
  end

  // Event pulses, registered.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cw_job_free_valid_o <= 1'b0;
      cw_cpl_done_valid_o <= 1'b0;
      cw_err_valid_o      <= 1'b0;
      cw_halt_valid_o     <= 1'b0;
      cq_irq_o            <= '0;
    end else begin
      cw_job_free_valid_o <= ev_fire && ev_info.is_job;
      cw_cpl_done_valid_o <= ev_fire;
      cw_err_valid_o      <= ev_fire && ev_written && ev_own;
      cw_halt_valid_o     <= ev_fire && !ev_written;
      cq_irq_o            <= '0;
      cq_irq_o[ev_queue]  <= ev_fire && ev_written && ev_info.irq;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ev_fire) begin
      cw_job_free_id_o    <= ev_info.job_id;
      cw_cpl_done_queue_o <= QID_W'(ev_queue);
      cw_err_queue_o      <= QID_W'(ev_queue);
      cw_halt_queue_o     <= QID_W'(ev_queue);
    end
  end

  // Fields not needed here: the ring base of an SQ and the software indices belong to the queue
  // manager; the low address bits of a 16-byte-aligned record are zero; resp[0] (EXOKAY) is OK;
  // q_busy is observed by the bound checker.
  logic unused_cplw;
  assign unused_cplw = ^{b_i.resp[0], b_i.id, src_gnt, q_busy};

endmodule
