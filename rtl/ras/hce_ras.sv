// hce_ras: RAS registers of the CSR block (aclk): error log, ECC counters, injection, scrub.
// Function : error log: a 16-entry FIFO of hce_err_rec_t, one record per event. Records come
//            from the completion writer (err_rec_*, always ready, written in the cycle they
//            arrive) and from scrub reports (uncorrectable words no job read: the read buffer's
//            descriptor buffer's and packet buffer's scrubbers, and engine RAS words with neither
//            corr nor uncorr set), each held in a one-entry register until a cycle without a
//            completion writer record, and built here as no-job records (SQ index
//            ERRLOG_NO_JOB_SQ_IDX); inline packet records wait in a 4-entry FIFO behind them. A
//            record that finds the log full, or a report that finds its holding register (or
//            FIFO) full, is dropped: overflow flag and dropped count. ERRLOG_DATA0..2 read the head record,
//            ERRLOG_POP removes it. err_cause_o pulses per logged job record, no-job record,
//            dropped record and refusal. Counters: per RAM id, corrected [15:0] and
//            uncorrectable [31:16] events, saturating, cleared by any write. Injection: INJECT
//            selects the RAM id, dbl, arm and core, INJECT_BITS the code bits; inj_o drives arm
//            only to the selected RAM id, which clears it with inj_fired_i; inj_eng_o flags an
//            engine-side target. SCRUB_CTRL drives scrub_o. Locks (hce_ras_lock): inj_allow_o
//            low locks the injection registers (hce_inj_regs allow_i).
// Latency  : reads combinational from flops (registered by the front end); writes at the next
//            edge; events registered once before counting and logging; err_cause_o one cycle
//            after the record reaches the log.
// Handshake: register port: one access per cycle, write applied when wr_valid_i and hit.
module hce_ras
  import hce_pkg::*;
#(
    parameter bit VERIFY = 0  // recomputation: REG_INJECT[6] silent (the bus-domain copy)
) (
    input  logic                              clk_i,                  // aclk
    input  logic                              rst_ni,                 // reset, active low
    // Register port from the CSR front end
    input  logic                              wr_valid_i,             // apply a write
    input  logic            [ CSR_ADDR_W-1:0] wr_addr_i,              // byte address
    input  logic            [           31:0] wr_data_i,              // write data
    input  logic            [            3:0] wr_strb_i,              // byte strobes
    output logic                              wr_hit_o,               // address is a RAS reg
    output logic                              wr_ro_o,                // register is read-only
    input  logic            [ CSR_ADDR_W-1:0] rd_addr_i,              // byte address
    output logic                              rd_hit_o,               // address is a RAS reg
    output logic            [           31:0] rd_data_o,              // read data
    // Error records (completion writer)
    input  logic                              err_rec_valid_i,        // record valid
    output logic                              err_rec_ready_o,        // always ready
    input  hce_err_rec_t                      err_rec_i,              // record
    output logic            [ERR_CAUSE_W-1:0] err_cause_o,            // pulses: REG_ERR_CAUSE bits
    // ECC events and scrub reports
    input  hce_ecc_evt_t                      rdbuf_evt_i,            // read reorder buffer
    input  hce_ecc_evt_t                      descbuf_evt_i,          // descriptor buffer
    input  logic                              rdbuf_scrub_valid_i,    // uncorrectable, no job
    input  logic            [           15:0] rdbuf_scrub_addr_i,     // its word address
    input  logic                              descbuf_scrub_valid_i,  // uncorrectable, no job
    input  logic            [           15:0] descbuf_scrub_addr_i,   // its word address
    input  logic                              ras_evt_valid_i,        // engine-domain event
    output logic                              ras_evt_ready_o,        // always ready
    input  hce_ras_evt_t                      ras_evt_i,              // event
    // Inline stream: packet records, packet-buffer events (tied off without INLINE_EN)
    input  logic                              inl_rec_valid_i,        // pulse: packet record
    input  hce_err_rec_t                      inl_rec_i,              // the record
    input  logic                              inl_rec_stream_i,       // STREAM_TID / too-long
    input  hce_ecc_evt_t                      pktbuf_evt_i,           // packet buffer
    input  logic                              pktbuf_scrub_valid_i,   // uncorrectable, no job
    input  logic            [           15:0] pktbuf_scrub_addr_i,    // its word address
    // Injection and scrub control
    output hce_ecc_inj_t    [NUM_RAM_IDS-1:0] inj_o,                  // per RAM id
    output logic                              inj_eng_o,              // target held by the engine
    input  logic            [NUM_RAM_IDS-1:0] inj_fired_i,            // injection applied
    output hce_scrub_ctrl_t                   scrub_o,                // bus-domain scrubbers
    // Security locks
    input  logic                              inj_en_i,               // life-cycle enable
    output logic                              inj_allow_o,            // injection allowed
    output logic                              inj_lock_o,             // INJ_LOCK level
    output logic                              key_csr_lock_o,         // KEY_CSR_LOCK level
    input  logic                              key_refused_i           // CSR key op refused
);

  localparam int unsigned LOG_DEPTH = ERRLOG_DEPTH;
  localparam int unsigned LOG_CNT_W = $clog2(LOG_DEPTH + 1);
  localparam int unsigned CNT_W = 16;
  localparam logic [CNT_W-1:0] CNT_MAX = '1;
  localparam int unsigned RAM_ID_W = $bits(hce_ram_id_e);

  typedef logic [CSR_ADDR_W-1:0] addr_t;

  // Error log
  logic                           log_in_ready;
  logic                           log_out_valid;
  logic                           log_pop;
  logic                           log_push;
  hce_err_rec_t                   log_head;
  logic         [  LOG_CNT_W-1:0] log_count;
  logic                           log_ovf_q;
  logic                           log_ovf_d;
  logic         [           15:0] log_drop_q;
  logic         [            2:0] log_drop_inc;  // records dropped this cycle
  logic                           log_ovf_clr;
  hce_err_rec_t                   log_in;
  logic                           log_cw_push;  // completion-writer record logged
  logic                           log_cw_drop;
  logic         [ERR_CAUSE_W-1:0] err_cause_q;
  // Scrub reports: one holding register per source (0 read buffer, 1 descriptor buffer,
  // 2 engine, 3 packet buffer), written into the log in a cycle without a completion-writer
  // record.
  localparam int unsigned NumRep = 4;
  localparam int unsigned InlFifoDepth = 4;
  // Inline packet records: a FIFO, as a flush retires one packet per cycle.
  logic                                        inl_fifo_in_ready;
  logic                                        inl_fifo_valid;
  logic                                        inl_fifo_pop;
  logic                                        inl_fifo_stream;
  hce_err_rec_t                                inl_fifo_rec;
  logic                                        inl_drop;
  logic                                        inl_push;  // inline record logged
  logic                                        pktbuf_scrub_valid_q;
  logic         [             15:0]            pktbuf_scrub_addr_q;
  hce_ecc_evt_t                                pktbuf_evt_q;
  logic         [       NumRep-1:0]            rep_in;
  hce_err_rec_t [       NumRep-1:0]            rep_rec_in;
  logic         [       NumRep-1:0]            rep_valid_q;
  hce_err_rec_t [       NumRep-1:0]            rep_rec_q;
  logic         [       NumRep-1:0]            rep_sel;  // one-hot: holding register logged now
  logic         [       NumRep-1:0]            rep_drop;
  logic                                        rep_push;
  hce_err_rec_t                                rep_rec_sel;
  // Counters
  hce_ecc_evt_t                                rdbuf_evt_q;
  hce_ecc_evt_t                                descbuf_evt_q;
  logic                                        rdbuf_scrub_valid_q;
  logic         [             15:0]            rdbuf_scrub_addr_q;
  logic                                        descbuf_scrub_valid_q;
  logic         [             15:0]            descbuf_scrub_addr_q;
  logic                                        ras_evt_count_q;  // engine word is counted
  logic                                        ras_evt_report_q;  // engine word is a scrub report
  logic                                        ras_evt_valid_q;
  hce_ras_evt_t                                ras_evt_q;
  logic         [  NUM_RAM_IDS-1:0][      1:0] corr_inc;
  logic         [  NUM_RAM_IDS-1:0][      1:0] uncorr_inc;
  logic         [  NUM_RAM_IDS-1:0][CNT_W-1:0] corr_cnt_q;
  logic         [  NUM_RAM_IDS-1:0][CNT_W-1:0] corr_cnt_d;
  logic         [  NUM_RAM_IDS-1:0][CNT_W-1:0] uncorr_cnt_q;
  logic         [  NUM_RAM_IDS-1:0][CNT_W-1:0] uncorr_cnt_d;
  logic         [  NUM_RAM_IDS-1:0]            cnt_clear;
  logic         [(1<<RAM_ID_W)-1:0]            inj_fired_all;  // fired, indexed by any RAM id value
  // Injection and scrub
  logic         [     RAM_ID_W-1:0]            inj_ram_q;
  // Register decode
  logic                                        wr_log_status;
  logic                                        wr_log_data;
  logic                                        wr_log_pop;
  logic                                        wr_cnt;
  logic                                        wr_inject;
  logic                                        wr_inject_bits;
  logic                                        wr_scrub;
  logic                                        wr_lock;
  logic                                        wr_lock_cnt;
  logic         [             31:0]            lock_rd;
  logic         [             31:0]            lock_cnt_rd;
  logic                                        inj_refused;
  logic         [             31:0]            wr_mask;
  logic         [             31:0]            inject_rd;
  logic         [             31:0]            inject_bits_rd;
  logic         [             31:0]            scrub_rd;

  function automatic logic is_cnt_addr(addr_t addr);
    return (addr >= addr_t'(REG_CORR_CNT_BASE)) &&
           (addr < addr_t'(REG_CORR_CNT_BASE + 4 * NUM_RAM_IDS));
  endfunction

  function automatic logic [RAM_ID_W-1:0] cnt_index(addr_t addr);
    return RAM_ID_W'((addr - addr_t'(REG_CORR_CNT_BASE)) >> 2);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Write decode (word addresses; byte offset bits ignored)
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    addr_t a;
    a = {wr_addr_i[CSR_ADDR_W-1:2], 2'b00};
    wr_log_status = (a == addr_t'(REG_ERRLOG_STATUS));
    wr_log_data    = (a == addr_t'(REG_ERRLOG_DATA0)) || (a == addr_t'(REG_ERRLOG_DATA1)) ||
                     (a == addr_t'(REG_ERRLOG_DATA2));
    wr_log_pop = (a == addr_t'(REG_ERRLOG_POP));
    wr_cnt = is_cnt_addr(a);
    wr_inject = (a == addr_t'(REG_INJECT));
    wr_inject_bits = (a == addr_t'(REG_INJECT_BITS));
    wr_scrub = (a == addr_t'(REG_SCRUB_CTRL));
    wr_lock = (a == addr_t'(REG_LOCK));
    wr_lock_cnt = (a == addr_t'(REG_LOCK_CNT));
    wr_hit_o       = wr_log_status || wr_log_data || wr_log_pop || wr_cnt || wr_inject ||
                     wr_inject_bits || wr_scrub || wr_lock || wr_lock_cnt;
    wr_ro_o = wr_log_status || wr_log_data;
  end

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      wr_mask[8*b+:8] = {8{wr_strb_i[b]}};
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Error log
  // ---------------------------------------------------------------------------------------------
  // ECC status of a no-job record of an uncorrectable word in the given RAM.
  function automatic hce_status_e ecc_status(hce_ram_id_e ram);
    case (ram)
      RAM_RD_BUF:     return ST_DATA_ECC;
      RAM_DESC_BUF:   return ST_DESC_ECC;
      RAM_PKT_BUF:    return ST_DATA_ECC;
      RAM_CTX:        return ST_CTX_ECC;
      RAM_KEY:        return ST_KEY_ECC;
      RAM_NODE_STACK: return ST_STACK_ECC;
      default:        return ST_STATE_PARITY;
    endcase
  endfunction

  function automatic hce_err_rec_t no_job_rec(hce_ram_id_e ram, logic [CORE_ID_W-1:0] core,
                                              logic [15:0] addr);
    hce_err_rec_t rec;
    rec        = '0;
    rec.status = ecc_status(ram);
    rec.sq_idx = ERRLOG_NO_JOB_SQ_IDX;
    rec.tag    = TAG_W'(core);
    rec.ram    = ram;
    rec.addr   = addr;
    return rec;
  endfunction

  always_comb begin
    rep_in = {pktbuf_scrub_valid_q, ras_evt_report_q, descbuf_scrub_valid_q, rdbuf_scrub_valid_q};
    rep_rec_in[0] = no_job_rec(RAM_RD_BUF, '0, rdbuf_scrub_addr_q);
    rep_rec_in[1] = no_job_rec(RAM_DESC_BUF, '0, descbuf_scrub_addr_q);
    rep_rec_in[2] = no_job_rec(ras_evt_q.ram, ras_evt_q.core, ras_evt_q.evt.addr);
    rep_rec_in[3] = no_job_rec(RAM_PKT_BUF, '0, pktbuf_scrub_addr_q);
  end

  hce_sync_fifo #(
      .WIDTH($bits(hce_err_rec_t) + 1),
      .DEPTH(InlFifoDepth)
  ) u_inl_rec (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (inl_rec_valid_i && inl_fifo_in_ready),
      .in_ready_o (inl_fifo_in_ready),
      .in_data_i  ({inl_rec_stream_i, inl_rec_i}),
      .out_valid_o(inl_fifo_valid),
      .out_ready_i(inl_fifo_pop),
      .out_data_o ({inl_fifo_stream, inl_fifo_rec}),
      .count_o    ()
  );

  assign inl_drop = inl_rec_valid_i && !inl_fifo_in_ready;

  // Fixed priority among the holding registers, only in a cycle without a completion-writer
  // record, and only into a log with room (a held report waits for room).
  always_comb begin
    rep_sel     = '0;
    rep_rec_sel = rep_rec_q[0];
    if (!err_rec_valid_i && log_in_ready) begin
      for (int k = NumRep - 1; k >= 0; k--) begin
        if (rep_valid_q[k]) begin
          rep_sel     = NumRep'(1) << k;
          rep_rec_sel = rep_rec_q[k];
        end
      end
    end
  end

  assign rep_push = |rep_sel;
  // An inline record goes in a cycle that neither a completion-writer record nor a held report
  // uses.
  assign inl_fifo_pop = inl_fifo_valid && !err_rec_valid_i && log_in_ready && !rep_push;
  assign inl_push = inl_fifo_pop;
  assign rep_drop = rep_in & rep_valid_q & ~rep_sel;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rep_valid_q <= '0;
    end else begin
      rep_valid_q <= (rep_valid_q & ~rep_sel) | rep_in;
    end
  end

  // A report that finds its register full is dropped; one being logged now is replaced.
  always_ff @(posedge clk_i) begin
    for (int k = 0; k < NumRep; k++) begin
      if (rep_in[k] && (!rep_valid_q[k] || rep_sel[k])) begin
        rep_rec_q[k] <= rep_rec_in[k];
      end
    end
  end

  hce_sync_fifo #(
      .WIDTH($bits(hce_err_rec_t)),
      .DEPTH(LOG_DEPTH)
  ) u_log (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (log_push),
      .in_ready_o (log_in_ready),
      .in_data_i  (log_in),
      .out_valid_o(log_out_valid),
      .out_ready_i(log_pop),
      .out_data_o (log_head),
      .count_o    (log_count)
  );

  // Never back-pressure the completion writer: a record that finds the log full is dropped
  // (overflow flag and dropped count) instead of being offered to the full FIFO.
  assign err_rec_ready_o = 1'b1;
  assign log_cw_push = err_rec_valid_i && log_in_ready;
  assign log_cw_drop = err_rec_valid_i && !log_in_ready;
  assign log_push = log_cw_push || rep_push || inl_push;
  assign log_in = err_rec_valid_i ? err_rec_i : (rep_push ? rep_rec_sel : inl_fifo_rec);
  assign log_pop = wr_valid_i && wr_log_pop && log_out_valid;
  assign log_ovf_clr = wr_valid_i && wr_log_pop && wr_strb_i[1] && wr_data_i[8];
  assign log_drop_inc    = 3'(log_cw_drop) + 3'(rep_drop[0]) + 3'(rep_drop[1]) + 3'(rep_drop[2]) +
                           3'(rep_drop[3]) + 3'(inl_drop);

  always_comb begin
    log_ovf_d = log_ovf_q;
    if (log_ovf_clr) begin
      log_ovf_d = 1'b0;
    end
    if (log_drop_inc != '0) begin
      log_ovf_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_ovf_q   <= 1'b0;
      log_drop_q  <= '0;
      err_cause_q <= '0;
    end else begin
      log_ovf_q <= log_ovf_d;
      if (log_ovf_clr) begin
        log_drop_q <= 16'(log_drop_inc);
      end else if ((log_drop_inc != '0) && (log_drop_q < 16'hFFF9)) begin
        log_drop_q <= log_drop_q + 16'(log_drop_inc);
      end else if (log_drop_inc != '0) begin
        log_drop_q <= 16'hFFFF;
      end
      // Every bit is assigned in every cycle: the causes this block does not raise register a
      // constant 0. A bit assigned only under reset is read by the synthesis front end as
      // undefined, not as a held 0, and a later OR folds it to 1 (make elab checks for it).
      err_cause_q <= '0;
      err_cause_q[ERR_CAUSE_JOB] <= log_cw_push || (inl_push && !inl_fifo_stream);
      err_cause_q[ERR_CAUSE_RAM] <= rep_push;
      err_cause_q[ERR_CAUSE_OVF] <= (log_drop_inc != '0);
      err_cause_q[ERR_CAUSE_INJ_REFUSED] <= inj_refused;
      err_cause_q[ERR_CAUSE_KEY_REFUSED] <= key_refused_i;
      // Recompute mismatch: the record of a verified job's ST_FAULT completion.
      err_cause_q[ERR_CAUSE_FAULT] <= VERIFY && log_cw_push && (err_rec_i.status == ST_FAULT);
      err_cause_q[ERR_CAUSE_STREAM] <= inl_push && inl_fifo_stream;
    end
  end

  assign err_cause_o = err_cause_q;

  // ---------------------------------------------------------------------------------------------
  // ECC event counters
  // ---------------------------------------------------------------------------------------------
  assign ras_evt_ready_o = 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdbuf_evt_q     <= '0;
      descbuf_evt_q   <= '0;
      pktbuf_evt_q    <= '0;
      ras_evt_valid_q <= 1'b0;
      ras_evt_q       <= '0;
    end else begin
      rdbuf_evt_q     <= rdbuf_evt_i;
      descbuf_evt_q   <= descbuf_evt_i;
      pktbuf_evt_q    <= pktbuf_evt_i;
      ras_evt_valid_q <= ras_evt_valid_i;
      if (ras_evt_valid_i) begin
        ras_evt_q <= ras_evt_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdbuf_scrub_valid_q   <= 1'b0;
      descbuf_scrub_valid_q <= 1'b0;
      pktbuf_scrub_valid_q  <= 1'b0;
    end else begin
      rdbuf_scrub_valid_q   <= rdbuf_scrub_valid_i;
      descbuf_scrub_valid_q <= descbuf_scrub_valid_i;
      pktbuf_scrub_valid_q  <= pktbuf_scrub_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rdbuf_scrub_valid_i) begin
      rdbuf_scrub_addr_q <= rdbuf_scrub_addr_i;
    end
    if (descbuf_scrub_valid_i) begin
      descbuf_scrub_addr_q <= descbuf_scrub_addr_i;
    end
    if (pktbuf_scrub_valid_i) begin
      pktbuf_scrub_addr_q <= pktbuf_scrub_addr_i;
    end
  end

  // An engine word with neither flag set is a scrub report (hce_ras_evt_t): logged, not counted.
  assign ras_evt_count_q  = ras_evt_valid_q && (ras_evt_q.evt.corr || ras_evt_q.evt.uncorr);
  assign ras_evt_report_q = ras_evt_valid_q && !ras_evt_q.evt.corr && !ras_evt_q.evt.uncorr;

  always_comb begin
    for (int r = 0; r < NUM_RAM_IDS; r++) begin
      logic from_fifo;
      from_fifo     = ras_evt_count_q && (ras_evt_q.ram == hce_ram_id_e'(r));
      corr_inc[r]   = 2'(from_fifo && ras_evt_q.evt.corr);
      uncorr_inc[r] = 2'(from_fifo && ras_evt_q.evt.uncorr);
      if (r == int'(RAM_RD_BUF)) begin
        corr_inc[r]   = corr_inc[r] + 2'(rdbuf_evt_q.corr);
        uncorr_inc[r] = uncorr_inc[r] + 2'(rdbuf_evt_q.uncorr);
      end
      if (r == int'(RAM_DESC_BUF)) begin
        corr_inc[r]   = corr_inc[r] + 2'(descbuf_evt_q.corr);
        uncorr_inc[r] = uncorr_inc[r] + 2'(descbuf_evt_q.uncorr);
      end
      if (r == int'(RAM_PKT_BUF)) begin
        corr_inc[r]   = corr_inc[r] + 2'(pktbuf_evt_q.corr);
        uncorr_inc[r] = uncorr_inc[r] + 2'(pktbuf_evt_q.uncorr);
      end
      cnt_clear[r] = wr_valid_i && wr_cnt && (cnt_index(wr_addr_i) == RAM_ID_W'(r));
    end
  end

  // Saturating counters; a write clears both halves (events of that cycle are dropped).
  always_comb begin
    for (int r = 0; r < NUM_RAM_IDS; r++) begin
      logic [CNT_W:0] corr_sum;
      logic [CNT_W:0] uncorr_sum;
      corr_sum        = {1'b0, corr_cnt_q[r]} + (CNT_W + 1)'(corr_inc[r]);
      uncorr_sum      = {1'b0, uncorr_cnt_q[r]} + (CNT_W + 1)'(uncorr_inc[r]);
      corr_cnt_d[r]   = corr_sum[CNT_W] ? CNT_MAX : corr_sum[CNT_W-1:0];
      uncorr_cnt_d[r] = uncorr_sum[CNT_W] ? CNT_MAX : uncorr_sum[CNT_W-1:0];
      if (cnt_clear[r]) begin
        corr_cnt_d[r]   = '0;
        uncorr_cnt_d[r] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corr_cnt_q   <= '0;
      uncorr_cnt_q <= '0;
    end else begin
      corr_cnt_q   <= corr_cnt_d;
      uncorr_cnt_q <= uncorr_cnt_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Injection and scrub registers (the same block as the engine copy in hce_eng_regs)
  // ---------------------------------------------------------------------------------------------
  logic       inj_arm;
  logic       inj_dbl;
  logic       inj_silent;  // applied by the engine copy only (state-bank targets)
  logic       unused_inj_silent;
  logic       inj_share1_unused;  // REG_INJECT bit 7: engine-domain targets only
  logic [7:0] inj_bit_a;
  logic [7:0] inj_bit_b;

  assign inj_fired_all = (1 << RAM_ID_W)'(inj_fired_i);
  assign unused_inj_silent = inj_silent ^ inj_share1_unused;

  hce_inj_regs #(
      .NUM_IDS(NUM_RAM_IDS),
      .SILENT (VERIFY)
  ) u_inj_regs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .wr_inject_i(wr_valid_i && wr_inject),
      .wr_bits_i  (wr_valid_i && wr_inject_bits),
      .wr_scrub_i (wr_valid_i && wr_scrub),
      .wdata_i    (wr_data_i),
      .wmask_i    (wr_mask),
      .arm_clr_i  (inj_fired_all[inj_ram_q]),
      .allow_i    (inj_allow_o),
      .refused_o  (inj_refused),
      .inject_rd_o(inject_rd),
      .bits_rd_o  (inject_bits_rd),
      .scrub_rd_o (scrub_rd),
      .ram_o      (inj_ram_q),
      .arm_o      (inj_arm),
      .dbl_o      (inj_dbl),
      .silent_o   (inj_silent),
      .share1_o   (inj_share1_unused),
      .bit_a_o    (inj_bit_a),
      .bit_b_o    (inj_bit_b),
      .scrub_o    (scrub_o)
  );

  always_comb begin
    for (int r = 0; r < NUM_RAM_IDS; r++) begin
      inj_o[r].arm   = inj_arm && (inj_ram_q == RAM_ID_W'(r));
      inj_o[r].dbl   = inj_dbl;
      inj_o[r].bit_a = inj_bit_a;
      inj_o[r].bit_b = inj_bit_b;
    end
  end

  // RAM ids with a bus-domain receiver; every other target is held by the engine copy. While
  // locked REG_INJECT is read here (zero), never from the engine copy, which may take a few
  // eclk cycles longer to see the lock.
  assign inj_eng_o = inj_allow_o && (inj_ram_q != RAM_ID_W'(RAM_RD_BUF)) &&
      (inj_ram_q != RAM_ID_W'(RAM_DESC_BUF)) && (inj_ram_q != RAM_ID_W'(RAM_PKT_BUF));

  // ---------------------------------------------------------------------------------------------
  // Security locks
  // ---------------------------------------------------------------------------------------------
  hce_ras_lock u_lock (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .inj_en_i      (inj_en_i),
      .wr_lock_i     (wr_valid_i && wr_lock),
      .wr_cnt_i      (wr_valid_i && wr_lock_cnt),
      .wdata_i       (wr_data_i),
      .wstrb_i       (wr_strb_i),
      .lock_rd_o     (lock_rd),
      .cnt_rd_o      (lock_cnt_rd),
      .inj_refused_i (inj_refused),
      .key_refused_i (key_refused_i),
      .inj_allow_o   (inj_allow_o),
      .inj_lock_o    (inj_lock_o),
      .key_csr_lock_o(key_csr_lock_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Read mux
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    addr_t a;
    a         = {rd_addr_i[CSR_ADDR_W-1:2], 2'b00};
    rd_hit_o  = 1'b1;
    rd_data_o = '0;
    if (a == addr_t'(REG_ERRLOG_STATUS)) begin
      rd_data_o = {log_drop_q, 7'b0, log_ovf_q, 8'(log_count)};
    end else if (a == addr_t'(REG_ERRLOG_DATA0)) begin
      rd_data_o = log_out_valid ? {16'b0, log_head.sq_idx == ERRLOG_NO_JOB_SQ_IDX,
                                   3'(log_head.queue), 4'(log_head.ram), 8'(log_head.status)} :
          '0;
    end else if (a == addr_t'(REG_ERRLOG_DATA1)) begin
      rd_data_o = log_out_valid ? log_head.tag : '0;
    end else if (a == addr_t'(REG_ERRLOG_DATA2)) begin
      rd_data_o = log_out_valid ? {log_head.addr, log_head.sq_idx} : '0;
    end else if (a == addr_t'(REG_ERRLOG_POP)) begin
      rd_data_o = '0;
    end else if (is_cnt_addr(a)) begin
      rd_data_o = {uncorr_cnt_q[cnt_index(a)], corr_cnt_q[cnt_index(a)]};
    end else if (a == addr_t'(REG_INJECT)) begin
      rd_data_o = inject_rd;
    end else if (a == addr_t'(REG_INJECT_BITS)) begin
      rd_data_o = inject_bits_rd;
    end else if (a == addr_t'(REG_SCRUB_CTRL)) begin
      rd_data_o = scrub_rd;
    end else if (a == addr_t'(REG_LOCK)) begin
      rd_data_o = lock_rd;
    end else if (a == addr_t'(REG_LOCK_CNT)) begin
      rd_data_o = lock_cnt_rd;
    end else begin
      rd_hit_o = 1'b0;
    end
  end

endmodule
