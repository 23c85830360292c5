// hce_wdma_gather: packs 64-bit output words into AXI beats at the destination alignment.
// Function : each DATA word (nbytes valid from byte 0) is shifted to its destination byte lane
//            and merged into a beat accumulator; a beat is written into the W FIFO with its
//            strobes when it is complete. A write burst holds consecutive beats of one job
//            inside one 16-beat-aligned block (so at most 16 beats, never across 4 KiB) and is
//            closed at the block end, at a word with burst_end, at a STATUS word, at a spill
//            header or when a word of another job or of the other kind (spill or not) arrives;
//            then its AW request (address, length, job, spill, core) is queued. A spill header
//            carries no bytes: it is consumed like a STATUS word (the caller takes its address
//            and core), and the words of the spill burst follow at that address. AW
//            is therefore issued only when all of its W beats are buffered, so the W channel
//            never waits for data that sits behind another job's words.
// Latency  : a word that completes a beat is in the W FIFO in the next cycle. One word per
//            cycle, except one extra cycle when a closing word leaves a partial second beat and
//            when a word of another job arrives while a burst is open.
// Handshake: word_valid_i/word_ready_o; job_addr_i is the current destination address of the
//            word's job (from the job table, or the spill pointer for a spill word), advanced
//            by the caller on word_adv_o; spill_core_i is the core of the current spill burst.
//            W beats and closed bursts leave through FIFOs (valid/ready).
module hce_wdma_gather
  import hce_pkg::*;
  import hce_dma_pkg::*;
#(
    parameter int unsigned AXI_DATA_W = 128,
    parameter int unsigned W_DEPTH = 16,
    parameter int unsigned AW_DEPTH = 4,
    localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8
) (
    input logic clk_i,  // aclk
    input logic rst_ni,  // aclk reset, active low
    // Output words (registered)
    input logic word_valid_i,  // word offered
    output logic word_ready_o,  // word consumed
    input hce_out_word_t word_i,  // DATA or STATUS word
    input logic [ADDR_W-1:0] job_addr_i,  // next destination byte of word_i (job or spill)
    input logic [CORE_ID_W-1:0] spill_core_i,  // core of the spill burst of word_i
    output logic word_adv_o,  // a DATA word was consumed (advance job)
    // Job status and burst accounting
    output logic status_valid_o,  // a STATUS word was consumed
    output logic hdr_valid_o,  // a spill header was consumed
    output logic close_valid_o,  // a burst was closed (one more BRESP due)
    output logic [JOB_ID_W-1:0] close_job_o,  // its job
    // W beats
    output logic wb_valid_o,  // beat offered
    input logic wb_ready_i,  // beat taken
    output logic [AXI_DATA_W-1:0] wb_data_o,  // beat data
    output logic [BEAT_BYTES-1:0] wb_strb_o,  // beat strobes
    // Closed bursts
    output logic bq_valid_o,  // burst offered
    input logic bq_ready_i,  // burst taken
    output hce_wdma_burst_t bq_o  // burst
);

  localparam int unsigned BEAT_LOG2 = $clog2(BEAT_BYTES);
  localparam int unsigned BLK_LOG2 = BEAT_LOG2 + BURST_LEN_W;
  localparam int unsigned POS_W = BEAT_LOG2 + 1;
  localparam int unsigned CNT_W = BURST_LEN_W + 1;

  if (AXI_DATA_W != 64 && AXI_DATA_W != 128) begin : gen_err_data_w
    $error("hce_wdma_gather: AXI_DATA_W must be 64 or 128");
  end
  if (W_DEPTH < BURST_BEATS) begin : gen_err_w_depth
    $error("hce_wdma_gather: the W FIFO must hold a whole burst");
  end

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [BEAT_BYTES-1:0] strb;
  } wbeat_t;

  logic   [  AXI_DATA_W-1:0] acc_data_q;  // partial beat, valid where acc_strb_q is set
  logic   [  AXI_DATA_W-1:0] acc_data;  // acc_data_q with the unstrobed bytes cleared
  logic   [  BEAT_BYTES-1:0] acc_strb_q;
  logic   [       CNT_W-1:0] bcnt_q;  // beats of the open burst already in the W FIFO
  logic   [      ADDR_W-1:0] baddr_q;  // beat-aligned start of the open burst
  logic   [    JOB_ID_W-1:0] bjob_q;  // job of the open burst
  logic                      bspill_q;  // the open burst is a spill burst
  logic   [   CORE_ID_W-1:0] bcore_q;  // its core
  logic                      flush_pend_q;  // the partial beat must close the burst next cycle

  logic                      open;
  logic                      room;
  logic                      is_data;
  logic                      is_hdr;
  logic                      other_job;
  logic   [   BEAT_LOG2-1:0] pos;
  logic   [         POS_W:0] end_pos;
  logic                      fills;
  logic                      straddles;
  logic                      blk_end;
  logic   [2*AXI_DATA_W-1:0] sh_data;
  logic   [2*BEAT_BYTES-1:0] sh_strb;
  logic   [  BEAT_BYTES-1:0] word_strb;
  logic   [      WORD_W-1:0] word_data;  // bytes at and above nbytes cleared
  logic   [  AXI_DATA_W-1:0] merged_data;
  logic   [  BEAT_BYTES-1:0] merged_strb;

  // Actions of this cycle.
  logic                      do_flush;  // close with the partial beat, no word consumed
  logic                      do_status;  // STATUS word or spill header: close the open burst
  logic                      do_switch;  // word of another job: close, keep the word
  logic                      do_word;  // DATA word merged
  logic                      push;
  wbeat_t                    push_beat;
  logic                      close;
  logic   [       CNT_W-1:0] close_beats;  // beats of the closed burst
  logic   [      ADDR_W-1:0] next_beat_addr;

  assign open      = (bcnt_q != '0) || (|acc_strb_q);
  assign is_data   = (word_i.kind == OUT_DATA) && !word_i.spill_hdr;
  assign is_hdr    = (word_i.kind == OUT_DATA) && word_i.spill_hdr;
  assign other_job = open && ((bjob_q != word_i.job_id) || (bspill_q != word_i.spill));

  // Bytes of a word beyond nbytes are undefined; they are cleared so that the OR-merge into the
  // beat accumulator keeps the bytes of the neighbouring words.
  always_comb begin
    for (int unsigned b = 0; b < WORD_BYTES; b++) begin
      word_data[8*b+:8] = (b < 32'(word_i.nbytes)) ? word_i.data[8*b+:8] : 8'h00;
    end
  end

  // The accumulator's data register has no reset and keeps old bytes after a close: only the
  // strobed bytes are used.
  always_comb begin
    for (int unsigned b = 0; b < BEAT_BYTES; b++) begin
      acc_data[8*b+:8] = acc_strb_q[b] ? acc_data_q[8*b+:8] : 8'h00;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Word placement: byte lane of the word's first byte, and the two-beat shifted copy
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    pos            = job_addr_i[BEAT_LOG2-1:0];
    end_pos        = (POS_W + 1)'(pos) + (POS_W + 1)'(word_i.nbytes);
    fills          = end_pos >= (POS_W + 1)'(BEAT_BYTES);
    straddles      = end_pos > (POS_W + 1)'(BEAT_BYTES);
    blk_end        = (job_addr_i[BLK_LOG2-1:BEAT_LOG2] == '1);
    word_strb      = BEAT_BYTES'((16'h1 << word_i.nbytes) - 16'h1);
    sh_data        = (2 * AXI_DATA_W)'(word_data) << {pos, 3'b000};
    sh_strb        = (2 * BEAT_BYTES)'(word_strb) << pos;
    merged_data    = acc_data | sh_data[AXI_DATA_W-1:0];
    merged_strb    = acc_strb_q | sh_strb[BEAT_BYTES-1:0];
    next_beat_addr = {job_addr_i[ADDR_W-1:BEAT_LOG2] + 1'b1, BEAT_LOG2'(0)};
  end

  // ---------------------------------------------------------------------------------------------
  // Action selection. Every action needs room for one W beat and one closed burst.
  // ---------------------------------------------------------------------------------------------
  logic wb_in_ready;
  logic bq_in_ready;

  assign room           = wb_in_ready && bq_in_ready;
  assign do_flush       = room && flush_pend_q;
  assign do_status      = room && !flush_pend_q && word_valid_i && !is_data;
  assign do_switch      = room && !flush_pend_q && word_valid_i && is_data && other_job;
  assign do_word        = room && !flush_pend_q && word_valid_i && is_data && !other_job;

  assign word_ready_o   = do_status || do_word;
  assign word_adv_o     = do_word;
  assign status_valid_o = do_status && !is_hdr;
  assign hdr_valid_o    = do_status && is_hdr;

  // W push and burst close.
  always_comb begin
    push           = 1'b0;
    push_beat.data = merged_data;
    push_beat.strb = merged_strb;
    close          = 1'b0;
    if (do_flush || do_status || do_switch) begin
      push           = |acc_strb_q;
      push_beat.data = acc_data;
      push_beat.strb = acc_strb_q;
      close          = open;
    end else if (do_word) begin
      push  = fills || word_i.burst_end;
      close = (fills && blk_end) || (word_i.burst_end && !straddles);
    end
  end

  assign close_beats   = bcnt_q + CNT_W'(push);
  assign close_valid_o = close;
  assign close_job_o   = open ? bjob_q : word_i.job_id;

  // ---------------------------------------------------------------------------------------------
  // Gather state
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_strb_q   <= '0;
      bcnt_q       <= '0;
      flush_pend_q <= 1'b0;
    end else if (do_flush || do_status || do_switch) begin
      acc_strb_q   <= '0;
      bcnt_q       <= '0;
      flush_pend_q <= 1'b0;
    end else if (do_word) begin
      if (fills) begin
        acc_strb_q <= sh_strb[2*BEAT_BYTES-1:BEAT_BYTES];
      end else if (word_i.burst_end) begin
        acc_strb_q <= '0;
      end else begin
        acc_strb_q <= merged_strb;
      end
      bcnt_q       <= close ? '0 : close_beats;
      flush_pend_q <= word_i.burst_end && straddles;
    end
  end

  always_ff @(posedge clk_i) begin
    if (do_word) begin
      acc_data_q <= fills ? sh_data[2*AXI_DATA_W-1:AXI_DATA_W] : merged_data;
    end
  end

  // The open burst starts at the word's beat, or at the next beat when the word closes a full
  // block and carries bytes into the next one.
  always_ff @(posedge clk_i) begin
    if (do_word && close && straddles) begin
      baddr_q  <= next_beat_addr;
      bjob_q   <= word_i.job_id;
      bspill_q <= word_i.spill;
      bcore_q  <= spill_core_i;
    end else if (do_word && !open) begin
      baddr_q  <= {job_addr_i[ADDR_W-1:BEAT_LOG2], BEAT_LOG2'(0)};
      bjob_q   <= word_i.job_id;
      bspill_q <= word_i.spill;
      bcore_q  <= spill_core_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // W FIFO and closed-burst FIFO
  // ---------------------------------------------------------------------------------------------
  wbeat_t          wb_out;
  hce_wdma_burst_t bq_in;

  hce_sync_fifo #(
      .WIDTH($bits(wbeat_t)),
      .DEPTH(W_DEPTH)
  ) u_w_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (push),
      .in_ready_o (wb_in_ready),
      .in_data_i  (push_beat),
      .out_valid_o(wb_valid_o),
      .out_ready_i(wb_ready_i),
      .out_data_o (wb_out),
      .count_o    ()
  );

  assign wb_data_o = wb_out.data;
  assign wb_strb_o = wb_out.strb;

  always_comb begin
    bq_in.addr  = (!open && do_word) ? {job_addr_i[ADDR_W-1:BEAT_LOG2], BEAT_LOG2'(0)} : baddr_q;
    bq_in.len   = BURST_LEN_W'(close_beats - 1'b1);
    bq_in.job   = close_job_o;
    bq_in.spill = open ? bspill_q : word_i.spill;
    bq_in.core  = open ? bcore_q : spill_core_i;
  end

  hce_sync_fifo #(
      .WIDTH($bits(hce_wdma_burst_t)),
      .DEPTH(AW_DEPTH)
  ) u_aw_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (close),
      .in_ready_o (bq_in_ready),
      .in_data_i  (bq_in),
      .out_valid_o(bq_valid_o),
      .out_ready_i(bq_ready_i),
      .out_data_o (bq_o),
      .count_o    ()
  );

  // Status and detail of a STATUS word are recorded by the job table, not here.
  logic unused_word;
  assign unused_word = ^{word_i.status, word_i.detail};

endmodule
