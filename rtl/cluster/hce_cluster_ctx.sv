// hce_cluster_ctx: save/restore engine of one core cluster (context-store port).
// Function : serves one lane's save or restore at a time (round-robin between the lanes'
//            requests). It holds the core (ctx_core_req_o: no core command is issued) only
//            while it uses the core's ports: a save from the request until its last state or
//            block-buffer read has been formatted, a restore from its state READs (issued once
//            the core has drained) until its last state word is written or it stops. The
//            count, metadata, partial-block and packer words move while the other lane's core
//            commands run. Save: (Keccak) one parity check of the state,
//            then the state words (core save port), the partial-block words (block buffer
//            through the save port, converted to message byte order, then the packer bytes of
//            the padding unit), the byte count and last the metadata word with set_valid; the
//            lane is done once that write is accepted. A kill before the first write stops the
//            save with nothing written; from the first write on the save completes (lock).
//            Restore: READs of the metadata, the count, the state and (once the metadata is
//            in) the partial-block words; each response is registered and applied in order:
//            metadata check, count and partial words to the padding unit, state words to the
//            core's restore port (a chain or tree midstate with ctx_core_wr_mid_o), and last
//            the packer bytes and word index. The first failure (metadata check, with the key
//            slot and generation for key_chk and part_bytes 0 for a midstate; uncorrectable
//            word) stops the reads; the rest are drained. A save stores the key fields. A
//            chain or tree midstate restore writes no tail (whole blocks: the padding start
//            cleared the packer).
// Latency  : one request per cycle from a 4-entry FIFO; a core read is registered in the
//            core and formatted one cycle later; a response is applied one cycle after it. The
//            core is held for n_state (+ partial-block words) + 2 cycles of a save after it
//            drained, and n_state + 4 cycles of a restore once the READs reach the store
//            without wait.
// Handshake: ctx_req valid/ready; ctx_rsp valid only (one per READ, in request order); lane
//            requests are levels held until the done pulse (a killed lane may drop its own;
//            an operation whose lane was killed gives none and applies nothing after it).
module hce_cluster_ctx
  import hce_pkg::*;
  import hce_core_pkg::BB_PAIR_BASE;
  import hce_cluster_pkg::*;
(
    input  logic                                clk_i,               // eclk
    input  logic                                rst_ni,              // active low
    // Lanes
    input  logic              [      LANES-1:0] lane_save_req_i,     // save wanted
    input  logic              [      LANES-1:0] lane_rst_req_i,      // restore wanted
    input  hce_ctx_lane_req_t [      LANES-1:0] lane_ctx_i,          // slot, alg, phase
    input  logic              [      LANES-1:0] lane_kill_i,         // lane's job killed
    output logic              [      LANES-1:0] ctx_lane_done_o,     // finished (pulse)
    output hce_ctx_res_e                        ctx_lane_res_o,      // ... result
    output hce_ctx_meta_t                       ctx_lane_meta_o,     // ... restored meta
    output logic              [      LANES-1:0] ctx_lane_lock_o,     // save past 1st write
    // Core ownership and save/restore port
    output logic                                ctx_core_req_o,      // engine wants core
    input  logic                                core_idle_i,         // core drained
    output logic                                ctx_core_rd_en_o,    // save read
    output logic              [STATE_IDX_W-1:0] ctx_core_rd_idx_o,   // ... index
    output logic                                ctx_core_rd_bb_o,    // ... block buffer
    output logic              [  LANE_ID_W-1:0] ctx_core_rd_half_o,  // ... pair half
    input  logic              [     WORD_W-1:0] core_ctx_rd_data_i,  // ... data (t+1)
    output logic              [            1:0] ctx_core_chk_o,      // Keccak check
    output logic                                ctx_core_wr_en_o,    // restore write
    output logic              [STATE_IDX_W-1:0] ctx_core_wr_idx_o,   // ... index
    output logic              [      LANES-1:0] ctx_core_wr_half_o,  // ... halves
    output logic              [     WORD_W-1:0] ctx_core_wr_data_o,  // ... data
    output logic                                ctx_core_wr_mid_o,   // ... into M too
    // Padding unit
    input  hce_pad_sess_t     [      LANES-1:0] pad_ctx_sess_i,      // count, partial
    output logic                                ctx_pad_rs_valid_o,  // restore write
    output hce_pad_rs_t                         ctx_pad_rs_o,        // ... payload
    // Context store
    output logic                                ctx_req_valid_o,     // request offered
    input  logic                                ctx_req_ready_i,     // request taken
    output hce_ctx_req_t                        ctx_req_o,           // request
    input  logic                                ctx_rsp_valid_i,     // READ response
    input  hce_ctx_rsp_t                        ctx_rsp_i,           // ... payload
    // State
    output logic                                idle_o               // no operation in flight
);

  typedef enum logic [2:0] {
    E_IDLE = 3'd0,
    E_WAIT = 3'd1,  // ask for the core until it is idle
    E_CHK  = 3'd2,  // save: Keccak parity check of the state
    E_RUN  = 3'd3,  // issue the words
    E_FIN  = 3'd4,  // save: wait for the metadata write; restore: responses, then the tail
    E_DONE = 3'd5   // report
  } hce_ctx_state_e;

  typedef enum logic [2:0] {
    SEG_META   = 3'd0,
    SEG_CNT_LO = 3'd1,
    SEG_CNT_HI = 3'd2,
    SEG_STATE  = 3'd3,
    SEG_PART   = 3'd4,
    SEG_TAIL   = 3'd5
  } hce_ctx_seg_e;

  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned FIFO_CNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned PEND_W = 6;  // READs in the FIFO or at the store (at most 49)
  localparam int unsigned HALF_W = WORD_W / 2;

  function automatic logic [WORD_W-1:0] bswap64(logic [WORD_W-1:0] w);
    logic [WORD_W-1:0] r;
    for (int b = 0; b < WORD_BYTES; b++) begin
      r[8*b+:8] = w[8*(WORD_BYTES-1-b)+:8];
    end
    return r;
  endfunction

  function automatic logic [HALF_W-1:0] bswap32(logic [HALF_W-1:0] w);
    return {w[7:0], w[15:8], w[23:16], w[31:24]};
  endfunction

  hce_ctx_state_e st_q;
  logic save_q;  // the operation is a save
  logic lane_q;
  logic rr_q;  // round-robin: lane 1 first when set
  hce_ctx_lane_req_t lr_q;
  logic keccak;
  logic sha256;
  logic [4:0] n_state;
  hce_pad_sess_t sess;

  // Stage A (issue) and stage B (format)
  hce_ctx_seg_e seg_q;
  logic [4:0] idx_q;
  logic issue_done_q;
  logic a_go;
  logic a_last;  // this step is the last of its segment
  hce_ctx_seg_e a_next_seg;
  logic a_fin;  // no step after this one
  logic b_valid_q;
  hce_ctx_seg_e b_seg_q;
  logic [4:0] b_idx_q;
  hce_ctx_req_t b_req;
  logic b_push;
  logic wrote_q;
  logic killed_q;
  logic lane_kill;
  // Request FIFO
  logic fifo_in_ready;
  logic [FIFO_CNT_W-1:0] fifo_count;
  logic room;
  // Restore responses
  logic r_valid_q;
  hce_ctx_rsp_t r_q;
  hce_ctx_seg_e rseg_q;
  logic [4:0] ridx_q;
  logic [PEND_W-1:0] pend_q;
  logic meta_in_q;  // metadata response applied
  hce_ctx_meta_t meta_q;
  hce_ctx_res_e res_q;  // first failure
  logic err_q;
  logic [4:0] rs_nwords_q;  // partial-block words to read
  logic [4:0] rs_widx_q;
  logic [2:0] rs_holdn_q;
  logic [55:0] rs_tail_q;
  logic r_apply;
  hce_ctx_meta_t r_meta;
  logic r_meta_bad;
  logic [7:0] r_blk_bytes;
  logic tail_write;

  assign keccak = alg_is_keccak(lr_q.alg);
  assign sha256 = alg_is_sha256_family(lr_q.alg);
  assign n_state = keccak ? 5'(STATE_WORDS) : 5'(8);
  assign sess = pad_ctx_sess_i[lane_q];
  assign lane_kill = lane_kill_i[lane_q];

  // The lane's kill input drops when the lane accepts its next job, which can be before this
  // operation has drained: the engine no longer holds the core after a kill, so the lane's
  // CORE_CLEAR, STATUS word and next accept run while a killed restore still waits for its
  // READ responses. The kill is therefore kept for the rest of the operation: no response of
  // a killed operation is applied to the core or the padding unit, and its done pulse is not
  // given (the lane left LS_SAVE or LS_ABSORB at the kill; a pulse would reach the lane's next
  // job, which would take it for the end of its own restore).
  logic op_kill_q;  // the lane was killed during this operation
  logic op_killed;

  assign op_killed = lane_kill || op_kill_q;

  // -----------------------------------------------------------------------------------------
  // Operation control
  // -----------------------------------------------------------------------------------------
  logic [LANES-1:0] req_any;
  logic pick;
  logic pick_lane;
  logic save_fin;
  logic rst_fin;

  assign req_any = lane_save_req_i | lane_rst_req_i;
  assign pick = (st_q == E_IDLE) && (req_any != '0);
  assign pick_lane = req_any[1] && (!req_any[0] || rr_q);

  // A save is finished when its metadata write has left the FIFO (or it stopped before its
  // first write); a restore when every READ was answered and applied and the tail written.
  // Idle: no operation, no request buffered or offered, no response outstanding.
  assign idle_o = (st_q == E_IDLE) && !b_valid_q && (fifo_count == '0) && (pend_q == '0) &&
      !r_valid_q && !ctx_req_valid_o;

  assign save_fin = issue_done_q && !b_valid_q && (fifo_count == '0);
  assign rst_fin = issue_done_q && !b_valid_q && (fifo_count == '0) && (pend_q == '0) && !r_valid_q;
  assign tail_write = (st_q == E_FIN) && !save_q && rst_fin && !err_q && !op_killed && !lr_q.mid;

  // A kill in the cycle of the pick (the lane's request is still up) counts for the picked
  // operation; lane_kill names the previous operation's lane in that cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_kill_q <= 1'b0;
    end else if (pick) begin
      op_kill_q <= lane_kill_i[pick_lane];
    end else if ((st_q != E_IDLE) && lane_kill) begin
      op_kill_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_q   <= E_IDLE;
      save_q <= 1'b0;
      lane_q <= 1'b0;
      rr_q   <= 1'b0;
    end else begin
      unique case (st_q)
        // A save waits for the core; a restore starts its READs at once (its state READs wait
        // for the core, see a_wait).
        E_IDLE: begin
          if (pick) begin
            st_q   <= lane_save_req_i[pick_lane] ? E_WAIT : E_RUN;
            lane_q <= pick_lane;
            save_q <= lane_save_req_i[pick_lane];
            rr_q   <= !pick_lane;
          end
        end
        // A lane killed before the engine started drops its request: nothing to do.
        E_WAIT: begin
          if (lane_kill || !req_any[lane_q]) begin
            st_q <= E_IDLE;
          end else if (core_idle_i) begin
            st_q <= (save_q && keccak) ? E_CHK : E_RUN;
          end
        end
        E_CHK:   st_q <= E_RUN;
        E_RUN: begin
          if (issue_done_q || (a_go && a_fin)) begin
            st_q <= E_FIN;
          end
        end
        E_FIN: begin
          if (save_q ? save_fin : rst_fin) begin
            st_q <= E_DONE;
          end
        end
        default: st_q <= E_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick) begin
      lr_q <= lane_ctx_i[pick_lane];
    end
  end

  // Core hold. Save: from E_WAIT until the last core read (state or block-buffer word) has
  // been formatted in stage B (the core's read register is used one cycle after the read).
  // Restore: from the cycle its metadata and count READs are out (stage A at the state words)
  // until the last state word is written, the READs stop or the lane is killed; its state
  // READs are issued only once the core has drained (core_own_q), so every state response
  // finds the core free.
  logic core_own_q;
  logic core_seg_a;  // stage A still has a core read to issue
  logic core_seg_b;  // stage B formats a core read
  logic rs_state_done_q;  // restore: last state word written, or stopped
  logic rs_hold_q;  // restore: stage A has reached the state READs
  logic core_hold;

  assign core_seg_a = (seg_q == SEG_STATE) || (seg_q == SEG_PART);
  assign core_seg_b = b_valid_q && ((b_seg_q == SEG_STATE) || (b_seg_q == SEG_PART));
  assign core_hold = save_q ?
      ((st_q == E_WAIT) || (st_q == E_CHK) || (((st_q == E_RUN) || (st_q == E_FIN)) &&
       ((core_seg_a && !issue_done_q && !killed_q) || core_seg_b))) :
      (((st_q == E_RUN) || (st_q == E_FIN)) && (rs_hold_q || (seg_q == SEG_STATE)) &&
       !rs_state_done_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_own_q      <= 1'b0;
      rs_state_done_q <= 1'b0;
      rs_hold_q       <= 1'b0;
    end else if (pick) begin
      core_own_q      <= 1'b0;
      rs_state_done_q <= 1'b0;
      rs_hold_q       <= 1'b0;
    end else begin
      if ((st_q == E_RUN) && (seg_q == SEG_STATE)) begin
        rs_hold_q <= 1'b1;
      end
      if (core_hold && core_idle_i) begin
        core_own_q <= 1'b1;
      end
      if (!save_q && ((r_apply && (rseg_q == SEG_STATE) && (ridx_q == n_state - 5'd1)) ||
                      err_q || op_killed || (issue_done_q && (pend_q == '0) && !r_valid_q &&
                                             !b_valid_q && (fifo_count == '0)))) begin
        rs_state_done_q <= 1'b1;
      end
    end
  end

  assign ctx_core_req_o = core_hold;
  assign ctx_core_chk_o = (st_q == E_CHK) ? (lr_q.sqz ? 2'b10 : 2'b11) : 2'b00;
  // Registered kill only: the lane's kill event depends on the done pulse (restore result).
  // A kill in the E_DONE cycle itself wins in the lane over the pulse.
  assign ctx_lane_done_o = ((st_q == E_DONE) && !op_kill_q) ? (LANES'(1) << lane_q) : '0;
  assign ctx_lane_res_o = save_q ? (killed_q ? CTX_RES_KILLED : CTX_RES_OK) : res_q;
  assign ctx_lane_meta_o = meta_q;
  assign ctx_lane_lock_o = (save_q && wrote_q && (st_q != E_IDLE)) ? (LANES'(1) << lane_q) : '0;

  // -----------------------------------------------------------------------------------------
  // Stage A: word order and core reads
  // -----------------------------------------------------------------------------------------
  // Save: STATE, PART (buffer words), TAIL (packer bytes), CNT_LO, CNT_HI, META. Restore:
  // META, CNT_LO, CNT_HI, STATE, then PART once the metadata response is in.
  assign room = (32'(fifo_count) + 32'(b_valid_q)) < FIFO_DEPTH;

  always_comb begin
    a_last     = 1'b1;
    a_next_seg = seg_q;
    a_fin      = 1'b0;
    if (save_q) begin
      unique case (seg_q)
        SEG_STATE: begin
          a_last = (idx_q == n_state - 5'd1);
          a_next_seg = lr_q.sqz ? SEG_CNT_LO : (sess.widx != '0) ? SEG_PART :
              (sess.hold_n != '0) ? SEG_TAIL : SEG_CNT_LO;
        end
        SEG_PART: begin
          a_last     = (idx_q == sess.widx - 5'd1);
          a_next_seg = (sess.hold_n != '0) ? SEG_TAIL : SEG_CNT_LO;
        end
        SEG_TAIL:   a_next_seg = SEG_CNT_LO;
        SEG_CNT_LO: a_next_seg = SEG_CNT_HI;
        SEG_CNT_HI: a_next_seg = SEG_META;
        default:    a_fin = 1'b1;
      endcase
    end else begin
      unique case (seg_q)
        SEG_META:   a_next_seg = SEG_CNT_LO;
        SEG_CNT_LO: a_next_seg = SEG_CNT_HI;
        SEG_CNT_HI: a_next_seg = SEG_STATE;
        SEG_STATE: begin
          a_last     = (idx_q == n_state - 5'd1);
          a_next_seg = SEG_PART;
        end
        default: begin
          a_last = (idx_q == rs_nwords_q - 5'd1);
          a_fin  = a_last;
        end
      endcase
    end
  end

  // A restore issues its partial-block READs only once the metadata is in (their number
  // comes from it) and stops at the first failure.
  logic a_wait;
  assign a_wait = !save_q && (((seg_q == SEG_PART) && (!meta_in_q || err_q ||
      (rs_nwords_q == '0))) || ((seg_q == SEG_STATE) && !core_own_q));
  // Issue stops for a save killed before its first write, and for a restore at its first
  // failure or when the lane is killed (the READs already issued are still answered).
  logic a_stop;
  assign a_stop = killed_q || (!save_q && (err_q || op_killed));
  assign a_go   = (st_q == E_RUN) && !issue_done_q && room && !a_wait && !a_stop;
  // A restore whose metadata names no partial-block word is done after the state words.
  logic no_part;
  assign no_part = !save_q && meta_in_q && (seg_q == SEG_PART) && (rs_nwords_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_q        <= SEG_META;
      idx_q        <= '0;
      issue_done_q <= 1'b0;
      b_valid_q    <= 1'b0;
    end else begin
      b_valid_q <= a_go;
      if (pick) begin
        seg_q        <= lane_save_req_i[pick_lane] ? SEG_STATE : SEG_META;
        idx_q        <= '0;
        issue_done_q <= 1'b0;
      end else if (a_go) begin
        if (a_fin) begin
          issue_done_q <= 1'b1;
        end else if (a_last) begin
          seg_q <= a_next_seg;
          idx_q <= '0;
        end else begin
          idx_q <= idx_q + 5'd1;
        end
      end else if ((st_q == E_RUN) && (a_stop || no_part)) begin
        issue_done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_go) begin
      b_seg_q <= seg_q;
      b_idx_q <= idx_q;
    end
  end

  assign ctx_core_rd_en_o = a_go && save_q && ((seg_q == SEG_STATE) || (seg_q == SEG_PART));
  assign ctx_core_rd_bb_o = (seg_q == SEG_PART);
  assign ctx_core_rd_idx_o = ((seg_q == SEG_PART) && sha256) ?
      (BB_PAIR_BASE | {2'b00, idx_q[2:0]}) : idx_q;
  assign ctx_core_rd_half_o = lane_q;

  // -----------------------------------------------------------------------------------------
  // Stage B: request word
  // -----------------------------------------------------------------------------------------
  always_comb begin
    hce_ctx_meta_t meta;
    meta            = '0;
    meta.alg        = lr_q.alg;
    meta.op         = lr_q.op;
    meta.flags      = {6'd0, lr_q.plain, lr_q.sqz};
    meta.part_bytes = lr_q.sqz ? 8'd0 : {sess.widx, sess.hold_n};
    meta.sqz_pos    = lr_q.sqz ? lr_q.sqz_pos : 8'd0;
    meta.key_slot   = lr_q.key_slot;
    meta.key_gen    = lr_q.key_gen;
    b_req           = '0;
    b_req.op        = save_q ? CTX_OP_WRITE : CTX_OP_READ;
    b_req.slot      = lr_q.slot;
    unique case (b_seg_q)
      SEG_META: begin
        b_req.widx      = CTX_WIDX_W'(CTX_W_META);
        b_req.set_valid = save_q;
        b_req.wdata     = save_q ? WORD_W'(meta) : '0;
      end
      SEG_CNT_LO: begin
        b_req.widx  = CTX_WIDX_W'(CTX_W_COUNT);
        b_req.wdata = save_q ? sess.cnt[63:0] : '0;
      end
      SEG_CNT_HI: begin
        b_req.widx  = CTX_WIDX_W'(CTX_W_COUNT + 1);
        b_req.wdata = save_q ? sess.cnt[127:64] : '0;
      end
      SEG_STATE: begin
        b_req.widx = CTX_WIDX_W'(CTX_W_STATE) + CTX_WIDX_W'(b_idx_q);
        if (save_q) begin
          b_req.wdata = sha256 ? {32'd0, core_ctx_rd_data_i[lane_q*HALF_W+:HALF_W]} :
              core_ctx_rd_data_i;
        end
      end
      SEG_PART: begin
        b_req.widx = CTX_WIDX_W'(CTX_W_PART) + CTX_WIDX_W'(b_idx_q);
        if (save_q) begin
          b_req.wdata = keccak ? core_ctx_rd_data_i :
              sha256 ? {bswap32(core_ctx_rd_data_i[63:32]), bswap32(core_ctx_rd_data_i[31:0])} :
              bswap64(core_ctx_rd_data_i);
        end
      end
      default: begin
        b_req.widx  = CTX_WIDX_W'(CTX_W_PART) + CTX_WIDX_W'(sess.widx);
        b_req.wdata = {8'd0, sess.hold};
      end
    endcase
  end

  // A save stops before its first write when the lane is killed (a parity error of the
  // check or of the last block arrives here at the latest with the first write); from the
  // first write on it completes. A restore's READs are never held back.
  assign b_push = b_valid_q && !killed_q && !(save_q && !wrote_q && lane_kill);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wrote_q  <= 1'b0;
      killed_q <= 1'b0;
    end else if (pick) begin
      wrote_q  <= 1'b0;
      killed_q <= 1'b0;
    end else begin
      if (b_push && save_q) begin
        wrote_q <= 1'b1;
      end
      if (save_q && !wrote_q && lane_kill && ((st_q == E_CHK) || (st_q == E_RUN) ||
                                              (st_q == E_FIN))) begin
        killed_q <= 1'b1;
      end
    end
  end

  hce_sync_fifo #(
      .WIDTH($bits(hce_ctx_req_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_req_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (b_push),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (b_req),
      .out_valid_o(ctx_req_valid_o),
      .out_ready_i(ctx_req_ready_i),
      .out_data_o (ctx_req_o),
      .count_o    (fifo_count)
  );

  // -----------------------------------------------------------------------------------------
  // Restore responses, registered and applied in request order
  // -----------------------------------------------------------------------------------------
  assign r_meta = hce_ctx_meta_t'(r_q.rdata);
  assign r_blk_bytes = alg_block_bytes(lr_q.alg);
  // The position fields are range-checked as well: an absorb state keeps fewer bytes than a
  // block, and a squeeze state has used 1..rate bytes of its last output block (a 0 or a
  // value beyond the rate would make the lane skip or output past the block).
  // A chain or tree midstate holds whole blocks only (the padding rebases on its count), and a
  // MAC session's context names the key slot and the generation it was made with.
  assign r_meta_bad = !r_q.slot_valid || (r_meta.alg != lr_q.alg) || (r_meta.op != lr_q.op) ||
      (r_meta.flags[0] != lr_q.sqz) || (!lr_q.sqz && (r_meta.part_bytes >= r_blk_bytes)) ||
      (lr_q.sqz && ((r_meta.sqz_pos == '0) || (r_meta.sqz_pos > r_blk_bytes))) ||
      (lr_q.mid && (r_meta.part_bytes != '0)) ||
      (lr_q.key_chk && ((r_meta.key_slot != lr_q.key_slot) || (r_meta.key_gen != lr_q.key_gen)));
  // A killed lane's restore only drains its responses: the lane clears its halves once the
  // engine lets go of the core, and its padding lane was flushed.
  assign r_apply = r_valid_q && !err_q && !r_q.uncorr && !op_killed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      pend_q    <= '0;
      rseg_q    <= SEG_META;
      ridx_q    <= '0;
      meta_in_q <= 1'b0;
      err_q     <= 1'b0;
      res_q     <= CTX_RES_OK;
    end else begin
      r_valid_q <= ctx_rsp_valid_i;
      pend_q <= pend_q + PEND_W'(b_push && !save_q) - PEND_W'(ctx_rsp_valid_i);
      if (pick) begin
        rseg_q    <= SEG_META;
        ridx_q    <= '0;
        meta_in_q <= 1'b0;
        err_q     <= 1'b0;
        res_q     <= CTX_RES_OK;
      end else if (r_valid_q) begin
        unique case (rseg_q)
          SEG_META: rseg_q <= SEG_CNT_LO;
          SEG_CNT_LO: rseg_q <= SEG_CNT_HI;
          SEG_CNT_HI: rseg_q <= SEG_STATE;
          SEG_STATE: begin
            if (ridx_q == n_state - 5'd1) begin
              rseg_q <= SEG_PART;
              ridx_q <= '0;
            end else begin
              ridx_q <= ridx_q + 5'd1;
            end
          end
          default: ridx_q <= ridx_q + 5'd1;
        endcase
        if (rseg_q == SEG_META) begin
          meta_in_q <= 1'b1;
        end
        if (!err_q) begin
          if (r_q.uncorr) begin
            err_q <= 1'b1;
            res_q <= CTX_RES_ECC;
          end else if ((rseg_q == SEG_META) && r_meta_bad) begin
            err_q <= 1'b1;
            res_q <= CTX_RES_INVALID;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ctx_rsp_valid_i) begin
      r_q <= ctx_rsp_i;
    end
    if (pick) begin
      rs_tail_q <= '0;
    end else if (r_apply && (rseg_q == SEG_PART) && (ridx_q == rs_widx_q)) begin
      rs_tail_q <= r_q.rdata[55:0];
    end
    if (r_apply && (rseg_q == SEG_META)) begin
      meta_q      <= r_meta;
      rs_widx_q   <= r_meta.part_bytes[7:3];
      rs_holdn_q  <= r_meta.part_bytes[2:0];
      rs_nwords_q <= r_meta.part_bytes[7:3] + 5'(r_meta.part_bytes[2:0] != '0);
    end
  end

  // Restore writes: state words into the core (a SHA-224/256 word into the lane's half),
  // count and partial-block words into the padding lane, then the tail.
  assign ctx_core_wr_en_o   = r_apply && (rseg_q == SEG_STATE);
  assign ctx_core_wr_idx_o  = ridx_q;
  assign ctx_core_wr_half_o = sha256 ? (LANES'(1) << lane_q) : '1;
  assign ctx_core_wr_data_o = sha256 ? {2{r_q.rdata[HALF_W-1:0]}} : r_q.rdata;
  assign ctx_core_wr_mid_o  = lr_q.mid;

  always_comb begin
    ctx_pad_rs_valid_o  = 1'b0;
    ctx_pad_rs_o        = '0;
    ctx_pad_rs_o.lane   = lane_q;
    ctx_pad_rs_o.widx   = ridx_q;
    ctx_pad_rs_o.data   = r_q.rdata;
    ctx_pad_rs_o.nbytes = rs_holdn_q;
    ctx_pad_rs_o.plain  = meta_q.flags[1];
    if (tail_write) begin
      ctx_pad_rs_valid_o = 1'b1;
      ctx_pad_rs_o.kind  = PAD_RS_TAIL;
      ctx_pad_rs_o.widx  = rs_widx_q;
      ctx_pad_rs_o.data  = {8'd0, rs_tail_q};
    end else if (r_apply) begin
      unique case (rseg_q)
        SEG_CNT_LO: begin
          ctx_pad_rs_valid_o = 1'b1;
          ctx_pad_rs_o.kind  = PAD_RS_CNT_LO;
        end
        SEG_CNT_HI: begin
          ctx_pad_rs_valid_o = 1'b1;
          ctx_pad_rs_o.kind  = PAD_RS_CNT_HI;
        end
        SEG_PART: begin
          ctx_pad_rs_valid_o = (ridx_q < rs_widx_q);
          ctx_pad_rs_o.kind  = PAD_RS_WORD;
        end
        default: ;
      endcase
    end
  end

endmodule
