// hce_cts_chain: chain sequencer of one cluster lane (CHAIN steps and the HMAC outer message).
// Function : CHAIN: offers one pass descriptor per step; for pass i streams T_i: the template
//            with the counter ctr_start + i big-endian at ctr_off0 and (unless 0xFF) ctr_off1,
//            patched on the outgoing word (counter over feedback, ctr_off1 last). SHA-224/256:
//            the template streams through for pass 0 only; passes 1.. are bb_patch passes
//            with no message, whose counter windows and feedback mask bb_patch_o gives the
//            core's CORE_INIT (it patches the block buffer from H). Other algorithms: the
//            template is buffered, pass i's feedback words are rotated to fb_off and written
//            into the buffer with byte enables, and T_{i+1} holds at its first word with
//            feedback bytes (or its last word) until they are in. OP_HMAC: no pass; the inner
//            digest is taken into the buffer and streamed once.
// Latency  : pass i+1 offered once T_i's last word has transferred (a bb_patch pass two
//            cycles after the previous take); a taken pass's first word is on cts_pad_word_o
//            in the next cycle, then one per cycle; a feedback word is written in the cycle it
//            is taken, and a held word loads in the cycle of the last one.
// Handshake: seq_cts, cts_ctrl_pass, cts_pad and fb are valid/ready; fb_ready_o is always
//            high (words after a kill are dropped). ctrl_cts_kill_i drops the job and lowers
//            the offered pass and message word; a start in the cycle of a kill belongs to the
//            next job. cts_ctrl_idle_o: no job, or the last pass taken and its message sent.
module hce_cts_chain
  import hce_pkg::*;
  import hce_cluster_pkg::*;
#(
    parameter int unsigned TMPL_WORDS = BLK_WORDS  // template buffer words (21 or 8)
) (
    input  logic           clk_i,                  // eclk
    input  logic           rst_ni,                 // eclk reset, active low
    // Controller: job and kill
    input  logic           ctrl_cts_start_i,       // job accepted (pulse)
    input  hce_cts_job_t   ctrl_cts_job_i,         // ... its fields
    input  logic           ctrl_cts_kill_i,        // lane's job ended: drop it
    // Template words from the lane's sequencer
    input  logic           seq_cts_valid_i,        // word offered
    output logic           seq_cts_ready_o,        // word taken
    input  hce_byte_word_t seq_cts_word_i,         // bytes from byte 0, last on the final word
    // Pass descriptors to the controller
    output logic           cts_ctrl_pass_valid_o,  // pass offered
    input  logic           ctrl_cts_pass_ready_i,  // pass taken
    output hce_cts_pass_t  cts_ctrl_pass_o,        // init, last, fb_bytes, msg_len
    // Message words to the padding unit
    output logic           cts_pad_valid_o,        // word offered
    input  logic           cts_pad_ready_i,        // word taken
    output hce_byte_word_t cts_pad_word_o,         // bytes from byte 0, last on the final word
    // Squeeze feedback
    input  logic           fb_valid_i,             // DATA word of an fb command offered
    output logic           fb_ready_o,             // word taken
    input  hce_out_word_t  fb_word_i,              // bytes from byte 0
    // Block-buffer patch of the lane's next CORE_INIT with mid (SHA-224/256 CHAIN)
    output hce_bb_patch_t  bb_patch_o,             // registered; en until the job ends
    // Status
    output logic           cts_ctrl_idle_o         // nothing of a job in flight
);

  localparam int unsigned WIDX_W = $clog2(TMPL_WORDS + 1);
  localparam int unsigned POS_W = 8;  // byte position in the template
  localparam int unsigned CTR_BYTES = 4;

  // A SHA-224/256 CHAIN template streams through (no buffer); the buffer holds the templates
  // of the other algorithms and the HMAC inner digest: 4 words hold a SHA-224/256 digest (a
  // unit of fewer than 8 words takes SHA-224/256 jobs only), 21 the SHAKE128 rate.
  if ((TMPL_WORDS < WORD_BYTES / 2) || (TMPL_WORDS * WORD_BYTES > (1 << POS_W))) begin : gen_err_tw
    $error("hce_cts_chain: TMPL_WORDS must hold a 32-byte digest and stay within 256 bytes");
  end

  typedef enum logic [2:0] {
    S_IDLE  = 3'd0,  // no job, or the job's last message loaded
    S_LOAD  = 3'd1,  // template words into the buffer
    S_OFFER = 3'd2,  // pass descriptor offered
    S_SEND  = 3'd3,  // message words of the pass into the output register
    S_FB    = 3'd4   // feedback words of the pass (HMAC: the inner digest) into the buffer
  } hce_cts_state_e;

  hce_chain_params_t prm;
  // Control
  hce_cts_state_e st_q;
  hce_cts_state_e st_d;
  logic hmac_q;
  logic first_q;  // pass 0 not yet taken
  logic [7:0] left_q;  // passes after the current one
  // Job fields (loaded by the start pulse)
  logic [15:0] msg_len_q;
  logic [WIDX_W-1:0] nw_last_q;  // index of the message's last word
  logic [3:0] last_nb_q;  // bytes of that word
  logic [POS_W-1:0] ctr_off0_q;
  logic [POS_W-1:0] ctr_off1_q;
  logic [2:0] ctr_w_q;  // 0: no counter (HMAC)
  logic ctr1_en_q;
  logic [POS_W-1:0] fb_off_q;
  logic [7:0] fb_len_q;
  logic [31:0] ctr_q;
  logic [CTR_BYTES-1:0][7:0] ctr_be_q;  // counter bytes, big-endian
  logic [CTR_BYTES-1:0][7:0] ctr_be_d;
  // Template buffer
  logic [TMPL_WORDS-1:0][WORD_W-1:0] buf_q;
  logic [TMPL_WORDS-1:0][WORD_W-1:0] buf_d;
  logic [TMPL_WORDS-1:0][WORD_BYTES-1:0] buf_be;
  logic [WIDX_W-1:0] ld_w_q;
  logic ld_take;
  // Feedback capture: rotate stage and write stage
  logic fb_take;
  logic [7:0] fb_left_q;
  logic [WIDX_W-1:0] fb_w_q;
  logic [WORD_BYTES-1:0] fb_mask;
  logic [2*WORD_W-1:0] fb_rot;
  logic [2*WORD_BYTES-1:0] fb_be;
  logic fb_end;
  logic fb_wr;
  logic [WIDX_W-1:0] fb_w1;
  logic fb_pend_q;  // feedback of the previous pass (HMAC: the inner digest) not yet all in
  logic fb_arm;  // a non-final pass's last message word loads: its feedback is due
  logic [WIDX_W-1:0] fb_w0;  // first buffer word with feedback bytes
  // Message output
  logic [WIDX_W-1:0] rd_w_q;
  logic rd_last;
  logic out_load;
  logic out_valid_q;
  hce_byte_word_t out_q;
  hce_byte_word_t out_d;
  logic [WORD_W-1:0] rd_word;
  logic pass_take;
  logic out_fbw;  // the next message word is at or past the first feedback word
  logic out_hold;  // the next message word waits for the feedback
  logic ctr_new_q;  // the counter changed in the previous cycle
  // Direct feedback (SHA-224/256 CHAIN)
  logic direct_q;  // passes after the first patch the core's block-buffer image
  logic dpass_take;  // a bb_patch pass is taken: no message
  logic msg_take;  // a pass with a message is taken
  logic msg_end;  // a pass's last message word loads
  hce_bb_patch_t patch_q;  // en unused: patch_en_q
  logic patch_en_q;
  logic [63:0] fb_be_d;

  assign prm = hce_chain_params_t'(ctrl_cts_job_i.params);

  // -----------------------------------------------------------------------------------------
  // Job state
  // -----------------------------------------------------------------------------------------
  assign ld_take = seq_cts_valid_i && (st_q == S_LOAD);
  assign pass_take = cts_ctrl_pass_valid_o && ctrl_cts_pass_ready_i;
  assign dpass_take = pass_take && direct_q && !first_q;
  assign msg_take = pass_take && !dpass_take;
  assign msg_end = out_load && rd_last;
  assign fb_take = fb_valid_i && fb_pend_q;
  assign fb_end = fb_take && (8'(fb_word_i.nbytes) >= fb_left_q);
  assign rd_last = (rd_w_q == nw_last_q);
  assign fb_arm = msg_end && !hmac_q && !direct_q && (left_q != '0);

  always_comb begin
    st_d = st_q;
    unique case (st_q)
      S_LOAD: begin
        if (ld_take && seq_cts_word_i.last) begin
          st_d = S_OFFER;
        end
      end
      // The pass's first word loads in the take cycle: a one-word message is sent at once.
      // The next pass is offered once the message is sent; its feedback words may still come.
      S_OFFER, S_SEND: begin
        if (msg_end) begin
          st_d = (hmac_q || (left_q == '0)) ? S_IDLE : S_OFFER;
        end else if (dpass_take) begin
          st_d = (left_q == '0) ? S_IDLE : S_OFFER;
        end else if (msg_take) begin
          st_d = S_SEND;
        end
      end
      // HMAC only: the inner digest is in before the message starts.
      S_FB: begin
        if (fb_end) begin
          st_d = S_SEND;
        end
      end
      default: st_d = S_IDLE;
    endcase
    if (ctrl_cts_kill_i) begin
      st_d = S_IDLE;
    end
    // A SHA-224/256 CHAIN job offers pass 0 at once: its template streams through.
    if (ctrl_cts_start_i) begin
      st_d = (ctrl_cts_job_i.op == OP_HMAC) ? S_FB :
          (((ctrl_cts_job_i.op == OP_CHAIN) && alg_is_sha256_family(ctrl_cts_job_i.alg)) ? S_OFFER :
          S_LOAD);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_q     <= S_IDLE;
      hmac_q   <= 1'b0;
      first_q  <= 1'b0;
      left_q   <= '0;
      direct_q <= 1'b0;
    end else begin
      st_q <= st_d;
      if (ctrl_cts_start_i) begin
        hmac_q   <= (ctrl_cts_job_i.op == OP_HMAC);
        first_q  <= 1'b1;
        left_q   <= (ctrl_cts_job_i.op == OP_HMAC) ? 8'd0 : (prm.steps - 8'd1);
        direct_q <= (ctrl_cts_job_i.op == OP_CHAIN) && alg_is_sha256_family(ctrl_cts_job_i.alg);
      end else begin
        if (pass_take) begin
          first_q <= 1'b0;
        end
        // The count drops when the next pass is offered, so a pass and the message that
        // follows it see the same count.
        if ((msg_end && !hmac_q && (left_q != '0)) || (dpass_take && (left_q != '0))) begin
          left_q <= left_q - 8'd1;
        end
      end
    end
  end

  // Job fields. An HMAC job's message is the digest at offset 0, without a counter.
  always_ff @(posedge clk_i) begin
    if (ctrl_cts_start_i) begin
      if (ctrl_cts_job_i.op == OP_HMAC) begin
        msg_len_q <= 16'(ctrl_cts_job_i.digest_bytes);
        nw_last_q <= WIDX_W'((ctrl_cts_job_i.digest_bytes - 8'd1) >> 3);
        last_nb_q <= {(ctrl_cts_job_i.digest_bytes[2:0] == 3'd0), ctrl_cts_job_i.digest_bytes[2:0]};
        ctr_w_q <= 3'd0;
        ctr1_en_q <= 1'b0;
        fb_off_q <= '0;
        fb_len_q <= ctrl_cts_job_i.digest_bytes;
      end else begin
        msg_len_q <= ctrl_cts_job_i.tmpl_len;
        nw_last_q <= WIDX_W'((ctrl_cts_job_i.tmpl_len - 16'd1) >> 3);
        last_nb_q <= {(ctrl_cts_job_i.tmpl_len[2:0] == 3'd0), ctrl_cts_job_i.tmpl_len[2:0]};
        ctr_w_q   <= prm.ctr_width[2:0];
        ctr1_en_q <= (prm.ctr_off1 != 8'hFF);
        fb_off_q  <= prm.fb_off;
        fb_len_q  <= prm.fb_len;
      end
      ctr_off0_q <= prm.ctr_off0;
      ctr_off1_q <= prm.ctr_off1;
    end
  end

  // Byte k of the counter written big-endian in ctr_w_q bytes is counter byte ctr_w_q - 1 - k.
  always_comb begin
    logic [1:0] sel;
    for (int unsigned k = 0; k < CTR_BYTES; k++) begin
      sel = ctr_w_q[1:0] - 2'd1 - 2'(k);
      ctr_be_d[k] = ctr_q[8*sel+:8];
    end
  end

  // Step counter: ctr_start for pass 0, one more after each pass's message. Its big-endian
  // bytes are registered while no message is sent, and a pass is offered from the second
  // cycle after the count changes, so the patch reads them from flops.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctr_new_q <= 1'b0;
    end else begin
      ctr_new_q <= msg_end || dpass_take || ctrl_cts_start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ctrl_cts_start_i) begin
      ctr_q <= prm.ctr_start;
    end else if (msg_end || dpass_take) begin
      ctr_q <= ctr_q + 32'd1;
    end
    if (st_q != S_SEND) begin
      ctr_be_q <= ctr_be_d;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Template load and feedback capture into the buffer
  // -----------------------------------------------------------------------------------------
  assign seq_cts_ready_o = (st_q == S_LOAD) || (direct_q && out_load);
  assign fb_ready_o = 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ld_w_q <= '0;
    end else if (ctrl_cts_start_i) begin
      ld_w_q <= '0;
    end else if (ld_take) begin
      ld_w_q <= ld_w_q + WIDX_W'(1);
    end
  end

  // Feedback word j goes to template bytes fb_off + 8j .. fb_off + 8j + 7: the upper bytes of
  // buffer word fb_off / 8 + j and the lower bytes of the next one. The word is shifted by the
  // job's constant fb_off mod 8 into a 128-bit window with byte enables (the word's bytes: the
  // squeeze unit sends exactly fb_bytes bytes), and both halves are written in the cycle the
  // word arrives: a byte shift, an index compare and the byte-enable merge, one stage.
  always_comb begin
    for (int unsigned b = 0; b < WORD_BYTES; b++) begin
      fb_mask[b] = (4'(b) < fb_word_i.nbytes);
    end
    fb_rot = {{WORD_W{1'b0}}, fb_word_i.data} << {fb_off_q[2:0], 3'b000};
    fb_be  = {{WORD_BYTES{1'b0}}, fb_mask} << fb_off_q[2:0];
  end

  assign fb_wr = fb_take && !ctrl_cts_kill_i;
  assign fb_w1 = fb_w_q + WIDX_W'(1);

  // Feedback of a pass is due from its last message word until its last byte is written; the
  // next pass's message holds at its first feedback word (and at its last word) meanwhile.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fb_pend_q <= 1'b0;
    end else if (ctrl_cts_start_i) begin
      fb_pend_q <= (ctrl_cts_job_i.op == OP_HMAC);
    end else if (ctrl_cts_kill_i) begin
      fb_pend_q <= 1'b0;
    end else if (fb_arm) begin
      fb_pend_q <= 1'b1;
    end else if (fb_end) begin
      fb_pend_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fb_left_q <= '0;
      fb_w_q    <= '0;
    end else begin
      if (ctrl_cts_start_i || fb_arm) begin
        fb_left_q <= (ctrl_cts_start_i && (ctrl_cts_job_i.op == OP_HMAC)) ?
            ctrl_cts_job_i.digest_bytes : (ctrl_cts_start_i ? prm.fb_len : fb_len_q);
        fb_w_q    <= (ctrl_cts_start_i && (ctrl_cts_job_i.op == OP_HMAC)) ? '0 :
            WIDX_W'((ctrl_cts_start_i ? prm.fb_off : fb_off_q) >> 3);
      end else if (fb_take) begin
        fb_left_q <= fb_end ? 8'd0 : (fb_left_q - 8'd8);
        fb_w_q    <= fb_w1;
      end
    end
  end

  // Buffer writes: a template word, or the two buffer words of one shifted feedback word.
  always_comb begin
    for (int unsigned w = 0; w < TMPL_WORDS; w++) begin
      buf_d[w]  = buf_q[w];
      buf_be[w] = '0;
      if (ld_take && (ld_w_q == WIDX_W'(w))) begin
        buf_d[w]  = seq_cts_word_i.data;
        buf_be[w] = '1;
      end
      if (fb_wr && (fb_w_q == WIDX_W'(w))) begin
        buf_d[w]  = fb_rot[WORD_W-1:0];
        buf_be[w] = fb_be[WORD_BYTES-1:0];
      end
      if (fb_wr && (fb_w1 == WIDX_W'(w))) begin
        buf_d[w]  = fb_rot[2*WORD_W-1:WORD_W];
        buf_be[w] = fb_be[2*WORD_BYTES-1:WORD_BYTES];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned w = 0; w < TMPL_WORDS; w++) begin
      for (int unsigned b = 0; b < WORD_BYTES; b++) begin
        if (buf_be[w][b]) begin
          buf_q[w][8*b+:8] <= buf_d[w][8*b+:8];
        end
      end
    end
  end

  // -----------------------------------------------------------------------------------------
  // Message output: buffer word, counter patch and byte count in one stage
  // -----------------------------------------------------------------------------------------
  // The first word of a pass loads in the cycle the controller takes the pass: the counter
  // bytes are complete whenever a pass is offered. While the previous pass's feedback is due,
  // the words before the first feedback word go out; that word (or the last one) waits for
  // the last feedback word and loads in its cycle, with the bytes being written bypassed
  // from the buffer's write data.
  assign fb_w0 = WIDX_W'(fb_off_q >> 3);
  assign out_fbw = (rd_w_q >= fb_w0);
  assign out_hold = fb_pend_q && !fb_end && (out_fbw || rd_last);
  assign out_load = ((st_q == S_SEND) || msg_take) && (!out_valid_q || cts_pad_ready_i) &&
      !out_hold && (!direct_q || seq_cts_valid_i);

  always_comb begin
    logic [POS_W:0] pos;
    logic [POS_W:0] d0;
    logic [POS_W:0] d1;
    rd_word = '0;
    for (int unsigned w = 0; w < TMPL_WORDS; w++) begin
      if (rd_w_q == WIDX_W'(w)) begin
        for (int unsigned b = 0; b < WORD_BYTES; b++) begin
          rd_word[8*b+:8] = buf_be[w][b] ? buf_d[w][8*b+:8] : buf_q[w][8*b+:8];
        end
      end
    end
    // Pass 0 of a SHA-224/256 CHAIN: the template word from the sequencer.
    if (direct_q) begin
      rd_word = seq_cts_word_i.data;
    end
    out_d        = '0;
    out_d.nbytes = rd_last ? last_nb_q : 4'd8;
    out_d.last   = rd_last;
    for (int unsigned b = 0; b < WORD_BYTES; b++) begin
      pos = ((POS_W + 1)'(rd_w_q) << 3) | (POS_W + 1)'(b);
      d0 = pos - {1'b0, ctr_off0_q};
      d1 = pos - {1'b0, ctr_off1_q};
      out_d.data[8*b+:8] = rd_word[8*b+:8];
      if (d0 < (POS_W + 1)'(ctr_w_q)) begin
        out_d.data[8*b+:8] = ctr_be_q[d0[1:0]];
      end
      if (ctr1_en_q && (d1 < (POS_W + 1)'(ctr_w_q))) begin
        out_d.data[8*b+:8] = ctr_be_q[d1[1:0]];
      end
      if (4'(b) >= out_d.nbytes) begin
        out_d.data[8*b+:8] = 8'h00;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_w_q      <= '0;
      out_valid_q <= 1'b0;
    end else begin
      if (ctrl_cts_start_i || (st_q == S_FB) || (out_load && rd_last)) begin
        rd_w_q <= '0;
      end else if (out_load) begin
        rd_w_q <= rd_w_q + WIDX_W'(1);
      end
      if (ctrl_cts_kill_i) begin
        out_valid_q <= 1'b0;
      end else if (out_load) begin
        out_valid_q <= 1'b1;
      end else if (cts_pad_ready_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load) begin
      out_q <= out_d;
    end
  end

  assign cts_pad_valid_o = out_valid_q;
  assign cts_pad_word_o  = out_q;

  // -----------------------------------------------------------------------------------------
  // Pass descriptor
  // -----------------------------------------------------------------------------------------
  always_comb begin
    cts_ctrl_pass_o          = '0;
    cts_ctrl_pass_o.init     = first_q ? PASS_INIT_RESTORE : PASS_INIT_MID;
    cts_ctrl_pass_o.bb_patch = direct_q && !first_q;
    cts_ctrl_pass_o.bb_fb    = direct_q && (left_q != '0);
    cts_ctrl_pass_o.last     = (left_q == '0);
    cts_ctrl_pass_o.fb_bytes = fb_len_q;
    cts_ctrl_pass_o.msg_len  = msg_len_q;
  end

  // In OFFER the output register holds at most the previous pass's last word: the next pass
  // is offered once that word has been taken.
  assign cts_ctrl_pass_valid_o = (st_q == S_OFFER) && !ctr_new_q && !out_valid_q;
  assign cts_ctrl_idle_o = (st_q == S_IDLE) && !out_valid_q;

  // -----------------------------------------------------------------------------------------
  // Block-buffer patch (direct feedback)
  // -----------------------------------------------------------------------------------------
  // The feedback mask and offset are the job's constants. A bb_patch pass's counter windows
  // load in the cycle the controller takes the pass, from the registered counter bytes of that
  // pass; they hold until the next take, which the controller makes only after this pass's
  // block was captured, so after the core applied them at the pass's CORE_INIT. Window c
  // covers message bytes 4 ctr_word .. 4 ctr_word + 7; the counter starts at its byte
  // ctr_off mod 4.
  always_comb begin
    for (int unsigned p = 0; p < 64; p++) begin
      fb_be_d[p] = (9'(p) >= {1'b0, prm.fb_off}) && (9'(p) < ({1'b0, prm.fb_off} +
          {1'b0, prm.fb_len}));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      patch_en_q <= 1'b0;
    end else if (ctrl_cts_start_i || ctrl_cts_kill_i) begin
      patch_en_q <= 1'b0;
    end else if (dpass_take) begin
      patch_en_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    logic [5:0] off;
    logic [3:0] k;
    patch_q.en <= 1'b0;  // unused: the enable is patch_en_q
    if (ctrl_cts_start_i) begin
      patch_q.fb_be  <= fb_be_d;
      patch_q.fb_off <= prm.fb_off[5:0];
    end
    if (dpass_take) begin
      for (int unsigned c = 0; c < 2; c++) begin
        off = (c == 0) ? ctr_off0_q[5:0] : ctr_off1_q[5:0];
        patch_q.ctr_en[c]   <= (c == 0) || ctr1_en_q;
        patch_q.ctr_word[c] <= off[5:2];
        for (int unsigned q = 0; q < 8; q++) begin
          k = 4'(q) - {2'b00, off[1:0]};
          patch_q.ctr_be[c][q]  <= (4'(q) >= {2'b00, off[1:0]}) && (k < {1'b0, ctr_w_q});
          patch_q.ctr_win[c][q] <= ctr_be_q[k[1:0]];
        end
      end
    end
  end

  always_comb begin
    bb_patch_o    = patch_q;
    bb_patch_o.en = patch_en_q;
  end

endmodule
