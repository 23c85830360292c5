// hce_vfy_cmp: one compare channel of the output arbiter for a verified job (eclk).
// Function : takes the output words of a job's primary run (prm_*) and of its copy (cpy_*)
//            into one FIFO each and compares them word by word at the compare position: DATA
//            words by their valid bytes, nbytes, burst_end, spill and spill_hdr (a spill
//            header's core field excepted), STATUS words by status. Only matched primary words
//            leave, and only whole bursts: out_valid_o rises while a matched burst (burst_end
//            or STATUS) waits at the read position. The copy's words are never passed. A
//            mismatch or a time-out stops the stream in its own cycle (a word already offered
//            and stalled stays offered, by the handshake rule), kills the runs whose STATUS has
//            not arrived, drops every further word and, once both STATUS words are in, offers
//            one ST_FAULT word. A non-OK STATUS of either run ends the job with that run's
//            status (the primary's first). prm_room_o / cpy_room_o: a whole burst fits.
// Latency  : a matched burst is offered in the cycle after its last word matched; one word
//            per cycle; kill_*_o and fault_valid_o in the cycle after the mismatch.
// Handshake: prm_*, cpy_*, out_* are valid/ready; alloc_i is a pulse while busy_o is low;
//            kill_prm_o, kill_cpy_o and fault_valid_o are pulses.
module hce_vfy_cmp
  import hce_pkg::*;
  import hce_disp_pkg::*;
#(
    parameter int unsigned FIFO_WORDS = VFY_FIFO_WORDS  // words per side, power of 2
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Allocation to one verified job (dispatcher)
    input  logic                            alloc_i,         // start a job (channel idle)
    input  logic            [ JOB_ID_W-1:0] alloc_job_id_i,  // its job id
    input  logic            [VFY_TMO_W-1:0] alloc_tmo_i,     // its time-out, 0 = none
    output logic                            busy_o,          // allocated, final STATUS not taken
    // Output words of the primary run
    input  logic                            prm_valid_i,
    output logic                            prm_ready_o,
    input  hce_out_word_t                   prm_word_i,
    output logic                            prm_room_o,      // a burst may start
    // Output words of the copy
    input  logic                            cpy_valid_i,
    output logic                            cpy_ready_o,
    input  hce_out_word_t                   cpy_word_i,
    output logic                            cpy_room_o,      // a burst may start
    // Matched words and the job's STATUS word, to the output arbiter
    output logic                            out_valid_o,
    input  logic                            out_ready_i,
    output hce_out_word_t                   out_o,
    // Ends (dispatcher: lane aborts; engine registers: fault count)
    output logic                            kill_prm_o,      // end the primary run
    output logic                            kill_cpy_o,      // end the copy
    output logic                            fault_valid_o,   // the job ends ST_FAULT
    output hce_vfy_detail_t                 fault_detail_o
);

  if ((FIFO_WORDS & (FIFO_WORDS - 1)) != 0 || FIFO_WORDS < 2 * OUT_BURST_WORDS) begin : gen_err
    $error("hce_vfy_cmp: FIFO_WORDS must be a power of 2, at least two output bursts");
  end

  localparam int unsigned IdxW = $clog2(FIFO_WORDS);
  localparam int unsigned PtrW = IdxW + 1;  // index and wrap bit

  typedef enum logic [1:0] {
    VC_IDLE  = 2'd0,  // not allocated
    VC_RUN   = 2'd1,  // comparing and releasing
    VC_DRAIN = 2'd2,  // ended early: dropping words until both STATUS words are in
    VC_END   = 2'd3   // offering the job's STATUS word (fin_q)
  } hce_vfy_state_e;

  hce_vfy_state_e                  state_q;
  hce_vfy_state_e                  state_d;
  logic           [  JOB_ID_W-1:0] job_id_q;
  logic           [ VFY_TMO_W-1:0] tmo_lim_q;
  logic           [ VFY_TMO_W-1:0] tmo_cnt_q;
  hce_out_word_t  [FIFO_WORDS-1:0] prm_mem_q;
  hce_out_word_t  [FIFO_WORDS-1:0] cpy_mem_q;
  logic           [      PtrW-1:0] prm_wr_q;
  logic           [      PtrW-1:0] prm_cmp_q;
  logic           [      PtrW-1:0] prm_rd_q;
  logic           [      PtrW-1:0] cpy_wr_q;
  logic           [      PtrW-1:0] cpy_rd_q;
  logic           [      PtrW-1:0] bursts_q;  // matched bursts at or after the read position
  logic           [ VFY_IDX_W-1:0] idx_q;  // DATA words matched
  logic                            prm_sts_in_q;  // the primary's STATUS word was taken
  logic                            cpy_sts_in_q;  // the copy's STATUS word was taken
  logic                            held_q;  // out_valid_o high and not taken last cycle
  hce_out_word_t                   fin_q;  // the job's STATUS word of an early end

  // ---------------------------------------------------------------------------------------------
  // Input side: a word is stored in RUN; in DRAIN and END it is taken and dropped.
  // ---------------------------------------------------------------------------------------------
  logic           [      PtrW-1:0] prm_used;
  logic           [      PtrW-1:0] cpy_used;
  logic                            prm_store;
  logic                            cpy_store;
  logic                            prm_take;
  logic                            cpy_take;
  logic                            prm_sts_now;  // a STATUS word of the run is taken in this cycle
  logic                            cpy_sts_now;

  assign prm_used = prm_wr_q - prm_rd_q;
  assign cpy_used = cpy_wr_q - cpy_rd_q;
  assign prm_ready_o = (state_q == VC_RUN) ? (prm_used != PtrW'(FIFO_WORDS)) : (state_q != VC_IDLE);
  assign cpy_ready_o = (state_q == VC_RUN) ? (cpy_used != PtrW'(FIFO_WORDS)) : (state_q != VC_IDLE);
  assign prm_room_o  = (state_q != VC_RUN) ||
      ((PtrW'(FIFO_WORDS) - prm_used) >= PtrW'(OUT_BURST_WORDS));
  assign cpy_room_o  = (state_q != VC_RUN) ||
      ((PtrW'(FIFO_WORDS) - cpy_used) >= PtrW'(OUT_BURST_WORDS));
  assign prm_take = prm_valid_i && prm_ready_o;
  assign cpy_take = cpy_valid_i && cpy_ready_o;
  assign prm_store = prm_take && (state_q == VC_RUN);
  assign cpy_store = cpy_take && (state_q == VC_RUN);
  assign prm_sts_now = prm_take && (prm_word_i.kind == OUT_STATUS);
  assign cpy_sts_now = cpy_take && (cpy_word_i.kind == OUT_STATUS);

  // ---------------------------------------------------------------------------------------------
  // Compare position: the primary's word at prm_cmp_q against the copy's head word.
  // ---------------------------------------------------------------------------------------------
  hce_out_word_t              pw;
  hce_out_word_t              cw;
  logic                       p_avail;
  logic                       c_avail;
  logic          [WORD_W-1:0] byte_mask;
  logic          [WORD_W-1:0] data_diff;
  logic                       flags_eq;
  logic                       p_err;  // the primary's word is a non-OK STATUS word
  logic                       c_err;
  logic                       step;  // the two words match: both advance
  logic                       mismatch;  // the two words differ, or the time-out expired
  logic                       err_end;  // a run ended with a non-OK status
  hce_vfy_kind_e              mis_kind;
  logic                       tmo_hit;

  // The words' job ids are the channel's job by the arbiter's routing and are not compared.
  logic                       unused_ids;
  assign unused_ids = ^{pw.job_id, cw.job_id};

  assign pw         = prm_mem_q[prm_cmp_q[IdxW-1:0]];
  assign cw         = cpy_mem_q[cpy_rd_q[IdxW-1:0]];
  assign p_avail    = (state_q == VC_RUN) && (prm_cmp_q != prm_wr_q);
  assign c_avail    = (state_q == VC_RUN) && (cpy_rd_q != cpy_wr_q);
  assign p_err      = p_avail && (pw.kind == OUT_STATUS) && (pw.status != ST_OK);
  assign c_err      = c_avail && (cw.kind == OUT_STATUS) && (cw.status != ST_OK);

  // Valid bytes of a DATA word (below nbytes); a spill header's core field is not compared.
  always_comb begin
    for (int unsigned b = 0; b < WORD_W / 8; b++) begin
      byte_mask[b*8+:8] = (pw.spill_hdr || (4'(b) < pw.nbytes)) ? 8'hFF : 8'h00;
    end
    if (pw.spill_hdr) begin
      byte_mask[ADDR_W+:2] = 2'b00;
    end
  end

  assign data_diff = (pw.data ^ cw.data) & byte_mask;
  assign flags_eq  = (pw.kind == cw.kind) && (pw.nbytes == cw.nbytes) &&
      (pw.burst_end == cw.burst_end) && (pw.spill == cw.spill) && (pw.spill_hdr == cw.spill_hdr);

  always_comb begin
    step     = 1'b0;
    mismatch = 1'b0;
    err_end  = 1'b0;
    mis_kind = VFY_KIND_DATA;
    if (p_err || c_err) begin
      err_end = 1'b1;
    end else if (p_avail && c_avail) begin
      // Two STATUS words here are both ST_OK (a non-OK one ends the job above).
      if ((pw.kind == OUT_STATUS) && (cw.kind == OUT_STATUS)) begin
        step = 1'b1;
      end else if (!flags_eq) begin
        mismatch = 1'b1;
        mis_kind = VFY_KIND_FLAGS;
      end else if ((pw.kind == OUT_DATA) && (data_diff != '0)) begin
        mismatch = 1'b1;
        mis_kind = VFY_KIND_DATA;
      end else begin
        step = 1'b1;
      end
    end else if (tmo_hit) begin
      mismatch = 1'b1;
      mis_kind = VFY_KIND_TIMEOUT;
    end
  end

  // Time-out: one side has a word at the compare position, the other none.
  assign tmo_hit = (tmo_lim_q != '0) && (p_avail != c_avail) && (tmo_cnt_q == tmo_lim_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tmo_cnt_q <= '0;
    end else if ((state_q != VC_RUN) || (p_avail == c_avail)) begin
      tmo_cnt_q <= '0;
    end else if (tmo_cnt_q != tmo_lim_q) begin
      tmo_cnt_q <= tmo_cnt_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Release: whole matched bursts from the read position. In the cycle of a mismatch or an
  // early end no new word is offered; a stalled offer stays until it is taken.
  // ---------------------------------------------------------------------------------------------
  hce_out_word_t rw;
  logic          rel_valid;
  logic          rel_xfer;
  logic          rel_burst_end;
  logic          step_burst_end;

  assign rw = prm_mem_q[prm_rd_q[IdxW-1:0]];
  assign rel_valid = ((state_q == VC_RUN) && (bursts_q != '0) && !mismatch && !err_end) || held_q;
  assign out_valid_o = (state_q == VC_END) || rel_valid;
  assign out_o = (state_q == VC_END) ? fin_q : rw;
  assign rel_xfer = rel_valid && out_ready_i && (state_q != VC_END);
  assign rel_burst_end = (rw.kind == OUT_STATUS) || rw.burst_end;
  assign step_burst_end = step && ((pw.kind == OUT_STATUS) || pw.burst_end);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
    end else begin
      held_q <= rel_valid && !out_ready_i && (state_q != VC_END);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // State.
  // ---------------------------------------------------------------------------------------------
  logic job_done;  // the job's STATUS word leaves in this cycle

  assign job_done = ((state_q == VC_END) && out_ready_i) || (rel_xfer && (rw.kind == OUT_STATUS));

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      VC_IDLE: begin
        if (alloc_i) begin
          state_d = VC_RUN;
        end
      end
      VC_RUN: begin
        if (mismatch || err_end) begin
          state_d = VC_DRAIN;
        end else if (job_done) begin
          state_d = VC_IDLE;
        end
      end
      VC_DRAIN: begin
        if ((prm_sts_in_q || prm_sts_now) && (cpy_sts_in_q || cpy_sts_now) && !held_q) begin
          state_d = VC_END;
        end
      end
      VC_END: begin
        if (job_done) begin
          state_d = VC_IDLE;
        end
      end
      default: state_d = VC_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= VC_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // Job fields, loaded on allocation.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_id_q  <= '0;
      tmo_lim_q <= '0;
    end else if (alloc_i && (state_q == VC_IDLE)) begin
      job_id_q  <= alloc_job_id_i;
      tmo_lim_q <= alloc_tmo_i;
    end
  end

  // STATUS arrival per run: set when the run's STATUS word is taken, cleared on allocation.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prm_sts_in_q <= 1'b0;
      cpy_sts_in_q <= 1'b0;
    end else if (alloc_i && (state_q == VC_IDLE)) begin
      prm_sts_in_q <= 1'b0;
      cpy_sts_in_q <= 1'b0;
    end else begin
      prm_sts_in_q <= prm_sts_in_q || prm_sts_now;
      cpy_sts_in_q <= cpy_sts_in_q || cpy_sts_now;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Pointers and counts.
  // ---------------------------------------------------------------------------------------------
  logic clear;

  assign clear = alloc_i && (state_q == VC_IDLE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prm_wr_q <= '0;
      cpy_wr_q <= '0;
    end else if (clear) begin
      prm_wr_q <= '0;
      cpy_wr_q <= '0;
    end else begin
      if (prm_store) begin
        prm_wr_q <= prm_wr_q + 1'b1;
      end
      if (cpy_store) begin
        cpy_wr_q <= cpy_wr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prm_cmp_q <= '0;
      cpy_rd_q  <= '0;
      idx_q     <= '0;
    end else if (clear) begin
      prm_cmp_q <= '0;
      cpy_rd_q  <= '0;
      idx_q     <= '0;
    end else if (step) begin
      prm_cmp_q <= prm_cmp_q + 1'b1;
      cpy_rd_q  <= cpy_rd_q + 1'b1;
      if (pw.kind == OUT_DATA) begin
        idx_q <= idx_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prm_rd_q <= '0;
    end else if (clear) begin
      prm_rd_q <= '0;
    end else if (rel_xfer) begin
      prm_rd_q <= prm_rd_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bursts_q <= '0;
    end else if (clear) begin
      bursts_q <= '0;
    end else begin
      bursts_q <= bursts_q + PtrW'(step_burst_end) - PtrW'(rel_xfer && rel_burst_end);
    end
  end

  // FIFO storage (datapath: no reset).
  always_ff @(posedge clk_i) begin
    if (prm_store) begin
      prm_mem_q[prm_wr_q[IdxW-1:0]] <= prm_word_i;
    end
    if (cpy_store) begin
      cpy_mem_q[cpy_wr_q[IdxW-1:0]] <= cpy_word_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Early end: the job's STATUS word, kills and the fault report.
  // ---------------------------------------------------------------------------------------------
  hce_out_word_t   fin_d;
  hce_vfy_detail_t det_d;

  always_comb begin
    det_d           = '0;
    det_d.kind      = mis_kind;
    det_d.idx       = idx_q;
    fin_d           = '0;
    fin_d.kind      = OUT_STATUS;
    fin_d.job_id    = job_id_q;
    fin_d.burst_end = 1'b1;
    if (p_err) begin
      fin_d.status = pw.status;
      fin_d.detail = pw.detail;
    end else if (c_err) begin
      fin_d.status = cw.status;
      fin_d.detail = cw.detail;
    end else begin
      fin_d.status = ST_FAULT;
      fin_d.detail = det_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if ((state_q == VC_RUN) && (mismatch || err_end)) begin
      fin_q <= fin_d;
    end
  end

  logic            kill_prm_q;
  logic            kill_cpy_q;
  logic            fault_q;
  hce_vfy_detail_t fault_det_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kill_prm_q <= 1'b0;
      kill_cpy_q <= 1'b0;
      fault_q    <= 1'b0;
    end else begin
      kill_prm_q <= (mismatch || err_end) && !(prm_sts_in_q || prm_sts_now);
      kill_cpy_q <= (mismatch || err_end) && !(cpy_sts_in_q || cpy_sts_now);
      fault_q    <= mismatch;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mismatch) begin
      fault_det_q <= det_d;
    end
  end

  assign kill_prm_o     = kill_prm_q;
  assign kill_cpy_o     = kill_cpy_q;
  assign fault_valid_o  = fault_q;
  assign fault_detail_o = fault_det_q;
  assign busy_o         = (state_q != VC_IDLE);

endmodule
