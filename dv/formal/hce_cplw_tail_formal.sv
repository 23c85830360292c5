// hce_cplw_tail_formal: SymbiYosys wrapper of hce_cplw, the completion writer, in a small
// configuration (2 queues, 128-bit data, window of 4), for the in-order CQ tail.
// Function : completions, AXI handshakes and BRESPs are free within the bus rules (a BRESP only
//            for a queue with a record in flight; a queue's ring holds more entries than its
//            records in flight, which the queue manager's CQ reservation ensures; the ring
//            size and base change only while the queue is disabled); reset in the first cycle.
//            Properties (also in hce_cplw_chk, bound in simulation): the CQ tail moves only on
//            an OKAY BRESP of its queue, by one entry in ring order, or to 0 at the ring
//            restart; on an open queue the entries from the tail to the issue pointer are
//            exactly its records in flight; a record, followed from its AW, is the one released
//            when its BRESP returns with every record issued before it released, and an OKAY
//            BRESP then moves the tail from that record's entry (the tail never passes a
//            record without its BRESP, and records land in ring order).
// Latency  : none (properties only).
// Handshake: none.
module hce_cplw_tail_formal
  import hce_pkg::*;
  import hce_dma_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  job_cpl_valid_i,
    input hce_job_cpl_t          job_cpl_i,
    input logic                  dcpl_valid_i,
    input hce_direct_cpl_t       dcpl_i,
    input hce_qcfg_t       [1:0] qcfg_in,
    input logic                  aw_ready_i,
    input logic                  w_ready_i,
    input logic                  b_valid_i,
    input hce_axi_b_t            b_i,
    input logic                  err_rec_ready_i,
    input logic                  track_i
);

  localparam int unsigned NQ = 2;
  localparam int unsigned CNT_W = 3;

  hce_qcfg_t                    qcfg          [NQ];
  logic                         job_cpl_ready;
  logic                         dcpl_ready;
  logic                         aw_valid;
  hce_axi_ax_t                  aw;
  logic                         b_ready;
  logic        [RING_IDX_W-1:0] cq_tail       [NQ];
  logic                         init_q = 1'b1;

  assign qcfg[0] = qcfg_in[0];
  assign qcfg[1] = qcfg_in[1];

  hce_cplw #(
      .AXI_DATA_W     (128),
      .NUM_QUEUES     (NQ),
      .DISPATCH_WINDOW(4)
  ) u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .job_cpl_valid_i    (job_cpl_valid_i),
      .job_cpl_ready_o    (job_cpl_ready),
      .job_cpl_i          (job_cpl_i),
      .dcpl_valid_i       (dcpl_valid_i),
      .dcpl_ready_o       (dcpl_ready),
      .dcpl_i             (dcpl_i),
      .qcfg_i             (qcfg),
      .aw_valid_o         (aw_valid),
      .aw_ready_i         (aw_ready_i),
      .aw_o               (aw),
      .w_valid_o          (),
      .w_ready_i          (w_ready_i),
      .w_data_o           (),
      .w_strb_o           (),
      .w_last_o           (),
      .b_valid_i          (b_valid_i),
      .b_ready_o          (b_ready),
      .b_i                (b_i),
      .cq_tail_o          (cq_tail),
      .cw_job_free_valid_o(),
      .cw_job_free_id_o   (),
      .cw_cpl_done_valid_o(),
      .cw_cpl_done_queue_o(),
      .cw_err_valid_o     (),
      .cw_err_queue_o     (),
      .cw_halt_valid_o    (),
      .cw_halt_queue_o    (),
      .cq_irq_o           (),
      .err_rec_valid_o    (),
      .err_rec_ready_i    (err_rec_ready_i),
      .err_rec_o          ()
  );

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // Records in flight per queue: AWs taken less BRESPs taken.
  logic                  take;
  logic                  b_fire;
  logic                  b_queue;
  logic                  sel_queue;
  logic      [CNT_W-1:0] infl_q     [NQ];
  logic      [     11:0] mask       [NQ];
  hce_qcfg_t             qcfg_prev_q[NQ];

  assign take      = aw_valid && aw_ready_i;
  assign b_fire    = b_valid_i && b_ready;
  assign b_queue   = b_i.id[0];
  assign sel_queue = aw.id[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      infl_q[0] <= '0;
      infl_q[1] <= '0;
    end else begin
      for (int unsigned q = 0; q < NQ; q++) begin
        infl_q[q] <= infl_q[q] + CNT_W'(take && (sel_queue == q)) -
            CNT_W'(b_fire && (b_queue == q));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    qcfg_prev_q[0] <= qcfg[0];
    qcfg_prev_q[1] <= qcfg[1];
  end

  // Environment.
  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
    if (b_valid_i) begin
      assume (b_i.id[AXI_ID_W-1:1] == '0);
      assume (infl_q[b_queue] != '0);
    end
    for (int unsigned q = 0; q < NQ; q++) begin
      mask[q] = 12'((16'd1 << qcfg[q].cq_log2) - 16'd1);
      assume (qcfg[q].cq_log2 == 4'd3);
      if (!init_q && qcfg[q].enable && qcfg_prev_q[q].enable) begin
        assume (qcfg[q].cq_base == qcfg_prev_q[q].cq_base);
      end
    end
    assume (job_cpl_i.cpl.queue[QID_W-1:1] == '0);
    assume (dcpl_i.queue[QID_W-1:1] == '0);
  end

  // Offers follow the valid/ready rule (held until taken).
  logic            jc_stall_q;
  logic            dc_stall_q;
  hce_job_cpl_t    jc_prev_q;
  hce_direct_cpl_t dc_prev_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jc_stall_q <= 1'b0;
      dc_stall_q <= 1'b0;
    end else begin
      jc_stall_q <= job_cpl_valid_i && !job_cpl_ready;
      dc_stall_q <= dcpl_valid_i && !dcpl_ready;
    end
  end
  always_ff @(posedge clk_i) begin
    jc_prev_q <= job_cpl_i;
    dc_prev_q <= dcpl_i;
  end
  always_comb begin
    if (rst_ni && !init_q && jc_stall_q) begin
      assume (job_cpl_valid_i && job_cpl_i == jc_prev_q);
    end
    if (rst_ni && !init_q && dc_stall_q) begin
      assume (dcpl_valid_i && dcpl_i == dc_prev_q);
    end
  end

  // Tail and issue pointer of the last cycle.
  logic [RING_IDX_W-1:0] tail_prev_q  [NQ];
  logic                  adv_prev_q   [NQ];
  logic                  reinit_prev_q[NQ];
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned q = 0; q < NQ; q++) begin
        tail_prev_q[q]   <= '0;
        adv_prev_q[q]    <= 1'b0;
        reinit_prev_q[q] <= 1'b0;
      end
    end else begin
      for (int unsigned q = 0; q < NQ; q++) begin
        tail_prev_q[q]   <= cq_tail[q];
        adv_prev_q[q]    <= b_fire && (b_queue == q) && !b_i.resp[1] && !u_dut.closed_q[q];
        reinit_prev_q[q] <= u_dut.reinit[q];
      end
    end
  end

  // One followed record: its queue, its ring entry and the records of its queue ahead of it.
  logic                  trk_q;
  logic                  trk_queue_q;
  logic [RING_IDX_W-1:0] trk_idx_q;
  logic [     CNT_W-1:0] trk_ahead_q;
  logic                  trk_hit;
  assign trk_hit = trk_q && b_fire && (b_queue == trk_queue_q) && (trk_ahead_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_q       <= 1'b0;
      trk_queue_q <= 1'b0;
      trk_idx_q   <= '0;
      trk_ahead_q <= '0;
    end else if (!trk_q) begin
      if (take && track_i) begin
        trk_q       <= 1'b1;
        trk_queue_q <= sel_queue;
        trk_idx_q   <= u_dut.iss_q[sel_queue];
        trk_ahead_q <= infl_q[sel_queue] - CNT_W'(b_fire && (b_queue == sel_queue));
      end
    end else if (b_fire && (b_queue == trk_queue_q)) begin
      if (trk_ahead_q == '0) begin
        trk_q <= 1'b0;
      end else begin
        trk_ahead_q <= trk_ahead_q - 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_ni && !init_q) begin
      for (int unsigned q = 0; q < NQ; q++) begin
        // The tail moves only by an OKAY BRESP (one entry, ring order) or the restart.
        if (reinit_prev_q[q]) begin
          assert (cq_tail[q] == '0);
        end else if (adv_prev_q[q]) begin
          assert (cq_tail[q] == ((tail_prev_q[q] == RING_IDX_W'(mask[q])) ? '0 :
                                 tail_prev_q[q] + 1'b1));
        end else begin
          assert (cq_tail[q] == tail_prev_q[q]);
        end
        assert (32'(cq_tail[q]) <= 32'(mask[q]) && 32'(u_dut.iss_q[q]) <= 32'(mask[q]));
        assert (32'(infl_q[q]) <= CPL_PER_QUEUE);
        // Open queue: the entries from the tail to the issue pointer are the records in flight.
        if (!u_dut.closed_q[q]) begin
          assert (((u_dut.iss_q[q] - cq_tail[q]) & RING_IDX_W'(mask[q])) == RING_IDX_W'(infl_q[q]));
        end
      end
      assert (u_dut.gen_queue[0].u_ord_fifo.count_q == infl_q[0]);
      assert (u_dut.gen_queue[1].u_ord_fifo.count_q == infl_q[1]);
      // An AW held for the port keeps the room it was offered with.
      if (u_dut.hold_q) begin
        assert (32'(infl_q[u_dut.hold_queue_q]) < CPL_PER_QUEUE);
      end
      if (trk_q) begin
        assert (trk_ahead_q < infl_q[trk_queue_q]);
        assert (32'(trk_idx_q) <= 32'(mask[trk_queue_q]));
        if (!u_dut.closed_q[trk_queue_q]) begin
          assert (((trk_idx_q - cq_tail[trk_queue_q]) & RING_IDX_W'(mask[trk_queue_q])) ==
                  RING_IDX_W'(trk_ahead_q));
        end
        if (trk_hit && !b_i.resp[1] && !u_dut.closed_q[trk_queue_q]) begin
          assert (cq_tail[trk_queue_q] == trk_idx_q);
        end
      end
    end
  end

endmodule
