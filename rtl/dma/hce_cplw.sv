// hce_cplw: completion writer: 16-byte completion records into the completion rings.
// Function : takes job completions from the write DMA (sent after every data BRESP of the job)
//            and direct completions from the queue manager, round robin, and writes each as an
//            hce_cpl_t at cq_base + cq_tail * 16 (one beat at 128-bit data, two at 64-bit) with
//            the queue's phase bit (1 on the first pass, flipped at every wrap). On the record's
//            BRESP: OKAY advances cq_tail, pulses cq_irq when the job asked for it, releases the
//            job id and the CQ reservation and, for a non-OK status, reports cw_err and an
//            error-log record; SLVERR/DECERR leaves cq_tail, halts the queue (cw_halt), releases
//            the job id and reservation and logs an error record. One record per queue is in
//            flight (its address needs the tail after the previous BRESP); records of different
//            queues overlap. A disabled queue keeps cq_tail and the phase (the records of its jobs
//            in flight land in its ring as usual); they return to 0 and 1 when it is enabled again,
//            after its record in flight, if any, has its BRESP.
// Latency  : a completion for a queue without a record in flight is the AW request (to the port
//            mux, which registers it) in the cycle it is offered, its first W beat with it;
//            BRESP to cq_tail and pulses 1 cycle; a queue's next record 2 cycles after BRESP.
// Handshake: valid/ready on both completion inputs, AW, W, B and err_rec; b_ready_o is low only
//            while an error record is due and the error-record register is full. The cw_* and
//            cq_irq_o outputs are single-cycle pulses without ready.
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
  localparam int unsigned CPL_LOG2 = $clog2(CPL_BYTES);  // record index to byte offset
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

  // Completion record in flight for one queue, kept for its BRESP.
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
  // Stage A: source selection; the queue must have no record in flight.
  // ---------------------------------------------------------------------------------------------
  logic [NUM_QUEUES-1:0] busy_q;
  logic [NUM_QUEUES-1:0] addr_stale_q;  // the queue's record address is being recomputed
  logic [NUM_QUEUES-1:0] reinit_q;  // the queue was disabled: its ring restarts at the enable
  logic [NUM_QUEUES-1:0] reinit;  // the ring state returns to tail 0, phase 1 in this cycle
  logic [NUM_QUEUES-1:0] q_open;  // a completion of the queue may be chosen
  logic [RING_IDX_W-1:0] tail_q[NUM_QUEUES];
  logic [NUM_QUEUES-1:0] phase_q;
  logic [ADDR_W-1:0] rec_addr_q[NUM_QUEUES];  // cq_base + cq_tail * 16
  rec_info_t info_q[NUM_QUEUES];

  logic [QIDX_W-1:0] jc_queue;
  logic [QIDX_W-1:0] dc_queue;
  logic [1:0] src_req;
  logic [1:0] src_gnt;
  logic arb_idx;
  logic src_idx;
  logic hold_q;  // the AW request waits for aw_ready_i: its source is frozen
  logic hold_idx_q;
  logic [QIDX_W-1:0] hold_queue_q;  // queue of the frozen request
  logic take;
  logic [QIDX_W-1:0] sel_queue;
  rec_info_t sel_info;
  logic [LEN_W-1:0] sel_out_bytes;
  logic wq_ready;

  assign jc_queue   = QIDX_W'(job_cpl_i.cpl.queue);
  assign dc_queue   = QIDX_W'(dcpl_i.queue);

  // A disabled queue is never closed to its completions (they would hold back every other
  // queue's behind them in the write DMA and the queue manager); only its own record in flight,
  // the address refresh and the ring restart at its enable close it.
  assign src_req[0] = job_cpl_valid_i && q_open[jc_queue];
  assign src_req[1] = dcpl_valid_i && q_open[dc_queue];

  hce_rr_arb #(
      .N(2)
  ) u_src_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (src_req),
      .accept_i (aw_valid_o && !hold_q),
      .gnt_o    (src_gnt),
      .gnt_idx_o(arb_idx)
  );

  // The chosen completion is the AW request itself (the port mux registers AW). While it waits,
  // its source stays chosen: its sender holds it, and only a take makes a queue busy or fills
  // the W FIFO, so the request and its payload stay stable.
  assign src_idx         = hold_q ? hold_idx_q : arb_idx;
  assign aw_valid_o      = src_req[src_idx] && wq_ready;
  assign take            = aw_valid_o && aw_ready_i;

  assign job_cpl_ready_o = take && (src_idx == 1'b0);
  assign dcpl_ready_o    = take && (src_idx == 1'b1);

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
    sel_rec.phase     = phase_q[sel_queue];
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
  // B: ring update, events and error records
  // ---------------------------------------------------------------------------------------------
  logic         [QIDX_W-1:0] b_queue;
  rec_info_t                 b_info;
  logic                      b_ok;
  logic                      b_need_err;
  logic                      b_fire;
  logic                      err_skid_ready;
  hce_err_rec_t              err_d;

  assign b_queue    = QIDX_W'(b_i.id);
  assign b_info     = info_q[b_queue];
  assign b_ok       = !b_i.resp[1];
  assign b_need_err = !b_ok || (b_info.status != ST_OK);
  assign b_ready_o  = !b_need_err || err_skid_ready;
  assign b_fire     = b_valid_i && b_ready_o;

  function automatic hce_ram_id_e ram_of_status(hce_status_e st);
    case (st)
      ST_DESC_ECC:     return RAM_DESC_BUF;
      ST_CTX_ECC:      return RAM_CTX;
      ST_KEY_ECC:      return RAM_KEY;
      ST_STACK_ECC:    return RAM_NODE_STACK;
      ST_STATE_PARITY: return RAM_STATE_BANK;
      default:         return RAM_RD_BUF;
    endcase
  endfunction

  always_comb begin
    err_d.status = b_ok ? b_info.status : ST_WRITE_BUS;
    err_d.queue  = QID_W'(b_queue);
    err_d.sq_idx = b_info.sq_idx;
    err_d.tag    = b_info.tag;
    err_d.ram    = b_ok ? ram_of_status(b_info.status) : RAM_RD_BUF;
    err_d.addr   = b_ok ? b_info.detail : DETAIL_RECORD_WRITE;
  end

  hce_skid_buf #(
      .WIDTH($bits(hce_err_rec_t))
  ) u_err_reg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (b_valid_i && b_need_err),
      .in_ready_o (err_skid_ready),
      .in_data_i  (err_d),
      .out_valid_o(err_rec_valid_o),
      .out_ready_i(err_rec_ready_i),
      .out_data_o (err_rec_o)
  );

  // Per-queue ring state.
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : gen_queue
    logic                  q_take;
    logic                  done;
    logic                  adv;
    logic [RING_IDX_W-1:0] last_idx;
    logic                  q_held;

    assign q_take    = take && (sel_queue == QIDX_W'(q));
    assign q_held    = hold_q && (hold_queue_q == QIDX_W'(q));
    assign done      = b_fire && (b_queue == QIDX_W'(q));
    assign adv       = done && b_ok;
    assign last_idx  = RING_IDX_W'((RING_IDX_W'(1) << qcfg_i[q].cq_log2) - RING_IDX_W'(1));
    // The restart waits for the record in flight and for an AW offer of the queue that is
    // waiting for the port mux (an offer is not withdrawn); it then closes the queue for its
    // cycle and the address refresh after it.
    assign reinit[q] = qcfg_i[q].enable && reinit_q[q] && !busy_q[q] && !q_held;
    assign q_open[q] = !busy_q[q] && !addr_stale_q[q] && !reinit[q];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        reinit_q[q] <= 1'b1;
      end else if (!qcfg_i[q].enable) begin
        reinit_q[q] <= 1'b1;
      end else if (reinit[q]) begin
        reinit_q[q] <= 1'b0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        busy_q[q] <= 1'b0;
      end else if (q_take) begin
        busy_q[q] <= 1'b1;
      end else if (done) begin
        busy_q[q] <= 1'b0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tail_q[q]  <= '0;
        phase_q[q] <= 1'b1;
      end else if (reinit[q]) begin
        tail_q[q]  <= '0;
        phase_q[q] <= 1'b1;
      end else if (adv) begin
        tail_q[q]  <= (tail_q[q] == last_idx) ? '0 : tail_q[q] + 1'b1;
        phase_q[q] <= (tail_q[q] == last_idx) ? ~phase_q[q] : phase_q[q];
      end
    end

    always_ff @(posedge clk_i) begin
      if (q_take) begin
        info_q[q] <= sel_info;
      end
    end

    // Record address, a 48-bit pointer add from flops, recomputed while no record is in flight;
    // in the cycle after the tail moves (or the ring restarts with a possibly new base) the
    // queue waits for the new address.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        addr_stale_q[q] <= 1'b1;
      end else begin
        addr_stale_q[q] <= adv || reinit[q];
      end
    end

    always_ff @(posedge clk_i) begin
      if (!busy_q[q]) begin
        rec_addr_q[q] <= qcfg_i[q].cq_base + ADDR_W'({tail_q[q], CPL_LOG2'(0)});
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
      cw_job_free_valid_o <= b_fire && b_info.is_job;
      cw_cpl_done_valid_o <= b_fire;
      cw_err_valid_o      <= b_fire && b_ok && (b_info.status != ST_OK);
      cw_halt_valid_o     <= b_fire && !b_ok;
      cq_irq_o            <= '0;
      cq_irq_o[b_queue]   <= b_fire && b_ok && b_info.irq;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_fire) begin
      cw_job_free_id_o    <= b_info.job_id;
      cw_cpl_done_queue_o <= QID_W'(b_queue);
      cw_err_queue_o      <= QID_W'(b_queue);
      cw_halt_queue_o     <= QID_W'(b_queue);
    end
  end

  // Fields not needed here: the ring base of an SQ and the software indices belong to the queue
  // manager; the low address bits of a 16-byte-aligned record are zero; resp[0] (EXOKAY) is OK.
  logic unused_cplw;
  assign unused_cplw = ^{b_i.resp[0], b_i.id, src_gnt};

endmodule
