// hce_cts_chain: chain sequencer of one cluster lane (CHAIN steps and the HMAC outer message).
// Function : CHAIN (every algorithm, direct feedback): offers one pass descriptor per step.
//            Pass 0 (a restore, or PASS_INIT_MID with mid_kept) streams T_0, the template from
//            the sequencer with the counter ctr_start big-endian at ctr_off0 and (unless 0xFF)
//            ctr_off1 (ctr_off1 last), so the padding unit builds step 0's block image; passes
//            1.. are bb_patch passes with no message, whose counter windows and feedback mask
//            bb_patch_o gives the core's CORE_INIT (it patches the block buffer from H or the
//            Keccak state). OP_HMAC: no pass; the inner digest is taken into the buffer and
//            streamed once as the outer message.
// Latency  : pass 0 offered two cycles after the start, a bb_patch pass two cycles after the
//            previous take; a taken pass's first word is on cts_pad_word_o in the next cycle,
//            then one per cycle as the sequencer delivers them; the HMAC message starts in the
//            cycle after the last digest word.
// Handshake: seq_cts, cts_ctrl_pass, cts_pad and fb are valid/ready; fb_ready_o is always
//            high (words after a kill, or when none is due, are dropped). ctrl_cts_kill_i drops
//            the job and lowers the offered pass and message word; a start in the cycle of a
//            kill belongs to the next job. cts_ctrl_idle_o: no job, or the last pass taken and
//            its message sent.
module hce_cts_chain
  import hce_pkg::*;
  import hce_cluster_pkg::*;
#(
    parameter int unsigned TMPL_WORDS = WORD_BYTES  // digest buffer words (8, or 4: 32 bytes)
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
    // Squeeze feedback (the HMAC inner digest)
    input  logic           fb_valid_i,             // DATA word of an fb command offered
    output logic           fb_ready_o,             // word taken
    input  hce_out_word_t  fb_word_i,              // bytes from byte 0
    // Block-buffer patch of the lane's next CORE_INIT (CHAIN steps after the first)
    output hce_bb_patch_t  bb_patch_o,             // registered; en until the job ends
    // Status
    output logic           cts_ctrl_idle_o         // nothing of a job in flight
);

  localparam int unsigned WIDX_W = $clog2(TMPL_WORDS + 1);
  localparam int unsigned POS_W = 8;  // byte position in the template
  localparam int unsigned CTR_BYTES = 4;
  // Message bytes a patch can name: a unit of fewer than 8 words runs SHA-224/256 only (a
  // 64-byte block); the others every algorithm (up to the SHAKE128 rate).
  localparam int unsigned PATCH_BYTES = (TMPL_WORDS < WORD_BYTES) ? 64 : BB_BYTES;

  // A CHAIN template streams through (no buffer); the buffer holds only the HMAC inner digest:
  // 8 words hold a SHA-512 digest, 4 a SHA-224/256 one (a unit of fewer than 8 words takes
  // SHA-224/256 jobs only).
  if ((TMPL_WORDS < WORD_BYTES / 2) || (TMPL_WORDS > WORD_BYTES)) begin : gen_err_tw
    $error("hce_cts_chain: TMPL_WORDS must hold a 32-byte digest and at most a 64-byte one");
  end

  typedef enum logic [1:0] {
    S_IDLE  = 2'd0,  // no job, or the job's last pass taken and its message loaded
    S_OFFER = 2'd1,  // pass descriptor offered
    S_SEND  = 2'd2,  // message words into the output register
    S_FB    = 2'd3   // HMAC: the inner digest into the buffer
  } hce_cts_state_e;

  hce_chain_params_t prm;
  // Control
  hce_cts_state_e st_q;
  hce_cts_state_e st_d;
  logic hmac_q;
  logic first_q;  // pass 0 not yet taken
  logic kept_q;  // pass 0 starts from the core's midstate store (mid_kept)
  logic [7:0] left_q;  // passes after the current one
  // Job fields (loaded by the start pulse)
  logic [15:0] msg_len_q;
  logic [POS_W-1:0] nw_last_q;  // index of the message's last word
  logic [3:0] last_nb_q;  // bytes of that word
  logic [POS_W-1:0] ctr_off0_q;
  logic [POS_W-1:0] ctr_off1_q;
  logic [2:0] ctr_w_q;  // 0: no counter (HMAC)
  logic ctr1_en_q;
  logic [7:0] fb_len_q;
  logic [31:0] ctr_q;
  logic [CTR_BYTES-1:0][7:0] ctr_be_q;  // counter bytes, big-endian
  logic [CTR_BYTES-1:0][7:0] ctr_be_d;
  logic ctr_new_q;  // the counter changed in the previous cycle
  // Digest buffer (HMAC)
  logic [TMPL_WORDS-1:0][WORD_W-1:0] buf_q;
  logic fb_take;
  logic fb_end;
  logic fb_pend_q;  // the HMAC inner digest not yet all in
  logic [7:0] fb_left_q;
  logic [WIDX_W-1:0] fb_w_q;
  // Message output
  logic [POS_W-1:0] rd_w_q;
  logic rd_last;
  logic out_load;
  logic out_valid_q;
  hce_byte_word_t out_q;
  hce_byte_word_t out_d;
  logic [WORD_W-1:0] rd_word;
  logic pass_take;
  logic dpass_take;  // a bb_patch pass is taken: no message
  logic msg_take;  // pass 0 is taken: its message streams
  logic msg_end;  // a message's last word loads
  // Block-buffer patch
  hce_bb_patch_t patch_q;  // en unused: patch_en_q
  logic patch_en_q;
  logic [BB_BYTES-1:0] fb_be_d;

  assign prm = hce_chain_params_t'(ctrl_cts_job_i.params);

  // -----------------------------------------------------------------------------------------
  // Job state
  // -----------------------------------------------------------------------------------------
  assign pass_take = cts_ctrl_pass_valid_o && ctrl_cts_pass_ready_i;
  assign dpass_take = pass_take && !first_q;
  assign msg_take = pass_take && first_q;
  assign msg_end = out_load && rd_last;
  assign fb_take = fb_valid_i && fb_pend_q;
  assign fb_end = fb_take && (8'(fb_word_i.nbytes) >= fb_left_q);
  assign rd_last = (rd_w_q == nw_last_q);

  always_comb begin
    st_d = st_q;
    unique case (st_q)
      // Pass 0's first word loads in its take cycle: a one-word template is sent at once. The
      // next pass is offered once the message is sent.
      S_OFFER: begin
        if (msg_take) begin
          st_d = msg_end ? ((left_q == '0) ? S_IDLE : S_OFFER) : S_SEND;
        end else if (dpass_take) begin
          st_d = (left_q == '0) ? S_IDLE : S_OFFER;
        end
      end
      S_SEND: begin
        if (msg_end) begin
          st_d = (hmac_q || (left_q == '0)) ? S_IDLE : S_OFFER;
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
    if (ctrl_cts_start_i) begin
      st_d = (ctrl_cts_job_i.op == OP_HMAC) ? S_FB : S_OFFER;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_q    <= S_IDLE;
      hmac_q  <= 1'b0;
      first_q <= 1'b0;
      kept_q  <= 1'b0;
      left_q  <= '0;
    end else begin
      st_q <= st_d;
      if (ctrl_cts_start_i) begin
        hmac_q  <= (ctrl_cts_job_i.op == OP_HMAC);
        first_q <= 1'b1;
        kept_q  <= ctrl_cts_job_i.mid_kept && (ctrl_cts_job_i.op == OP_CHAIN);
        left_q  <= (ctrl_cts_job_i.op == OP_HMAC) ? 8'd0 : (prm.steps - 8'd1);
      end else begin
        if (pass_take) begin
          first_q <= 1'b0;
        end
        // The count drops when the next pass is offered, so a pass and its message see the
        // same count.
        if (((msg_end && !hmac_q) || dpass_take) && (left_q != '0)) begin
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
        nw_last_q <= POS_W'((ctrl_cts_job_i.digest_bytes - 8'd1) >> 3);
        last_nb_q <= {(ctrl_cts_job_i.digest_bytes[2:0] == 3'd0), ctrl_cts_job_i.digest_bytes[2:0]};
        ctr_w_q <= 3'd0;
        ctr1_en_q <= 1'b0;
        fb_len_q <= ctrl_cts_job_i.digest_bytes;
      end else begin
        msg_len_q <= ctrl_cts_job_i.tmpl_len;
        nw_last_q <= POS_W'((ctrl_cts_job_i.tmpl_len - 16'd1) >> 3);
        last_nb_q <= {(ctrl_cts_job_i.tmpl_len[2:0] == 3'd0), ctrl_cts_job_i.tmpl_len[2:0]};
        ctr_w_q   <= prm.ctr_width[2:0];
        ctr1_en_q <= (prm.ctr_off1 != 8'hFF);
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

  // Step counter: ctr_start for pass 0, one more after pass 0's message and at each bb_patch
  // take. Its big-endian bytes are registered while no message is sent, and a pass is offered
  // from the second cycle after the count changes, so the patches read them from flops.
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
  // HMAC inner digest into the buffer
  // -----------------------------------------------------------------------------------------
  // The digest comes at offset 0: squeeze word j is buffer word j (bytes above the word's
  // count are never sent: the output clears them).
  assign fb_ready_o = 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fb_pend_q <= 1'b0;
      fb_left_q <= '0;
      fb_w_q    <= '0;
    end else if (ctrl_cts_start_i) begin
      fb_pend_q <= (ctrl_cts_job_i.op == OP_HMAC);
      fb_left_q <= ctrl_cts_job_i.digest_bytes;
      fb_w_q    <= '0;
    end else if (ctrl_cts_kill_i) begin
      fb_pend_q <= 1'b0;
    end else if (fb_take) begin
      fb_pend_q <= !fb_end;
      fb_left_q <= fb_end ? 8'd0 : (fb_left_q - 8'd8);
      fb_w_q    <= fb_w_q + WIDX_W'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned w = 0; w < TMPL_WORDS; w++) begin
      if (fb_take && !ctrl_cts_kill_i && (fb_w_q == WIDX_W'(w))) begin
        buf_q[w] <= fb_word_i.data;
      end
    end
  end

  // -----------------------------------------------------------------------------------------
  // Message output: template word (CHAIN pass 0) or buffer word (HMAC), counter patch and byte
  // count in one stage
  // -----------------------------------------------------------------------------------------
  // Pass 0's first word loads in the cycle the controller takes the pass (the counter bytes are
  // complete whenever a pass is offered); a CHAIN word loads only as the sequencer offers it.
  assign out_load = ((st_q == S_SEND) || msg_take) && (!out_valid_q || cts_pad_ready_i) &&
      (hmac_q || seq_cts_valid_i);
  assign seq_cts_ready_o = out_load && !hmac_q;

  always_comb begin
    logic [POS_W:0] pos;
    logic [POS_W:0] d0;
    logic [POS_W:0] d1;
    rd_word = seq_cts_word_i.data;
    if (hmac_q) begin
      rd_word = '0;
      for (int unsigned w = 0; w < TMPL_WORDS; w++) begin
        if (rd_w_q == POS_W'(w)) begin
          rd_word = buf_q[w];
        end
      end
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
      if (ctrl_cts_start_i || msg_end) begin
        rd_w_q <= '0;
      end else if (out_load) begin
        rd_w_q <= rd_w_q + POS_W'(1);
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
    // Pass 0 restores the midstate from the context store unless the core's midstate store
    // still holds it from an earlier CHAIN job of the slot (mid_kept, cluster page).
    cts_ctrl_pass_o.init     = (first_q && !kept_q) ? PASS_INIT_RESTORE : PASS_INIT_MID;
    cts_ctrl_pass_o.bb_patch = !first_q;
    cts_ctrl_pass_o.bb_fb    = (left_q != '0);
    cts_ctrl_pass_o.last     = (left_q == '0);
    cts_ctrl_pass_o.fb_bytes = fb_len_q;
    cts_ctrl_pass_o.msg_len  = msg_len_q;
  end

  // In OFFER the output register holds at most pass 0's last word: the next pass is offered
  // once that word has been taken.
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
    for (int unsigned p = 0; p < BB_BYTES; p++) begin
      fb_be_d[p] = (p < PATCH_BYTES) && (9'(p) >= {1'b0, prm.fb_off}) &&
          (9'(p) < ({1'b0, prm.fb_off} + {1'b0, prm.fb_len}));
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
    logic [POS_W-1:0] off;
    logic [3:0] k;
    patch_q.en <= 1'b0;  // unused: the enable is patch_en_q
    if (ctrl_cts_start_i) begin
      patch_q.fb_be  <= fb_be_d;
      patch_q.fb_off <= prm.fb_off;
    end
    if (dpass_take) begin
      for (int unsigned c = 0; c < 2; c++) begin
        off = (c == 0) ? ctr_off0_q : ctr_off1_q;
        patch_q.ctr_en[c]   <= (c == 0) || ctr1_en_q;
        patch_q.ctr_word[c] <= off[POS_W-1:2];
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
    for (int unsigned p = PATCH_BYTES; p < BB_BYTES; p++) begin
      bb_patch_o.fb_be[p] = 1'b0;
    end
  end

endmodule
