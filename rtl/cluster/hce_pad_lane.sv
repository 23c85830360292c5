// hce_pad_lane: stage 1 of one padding lane: job registers, step control and byte packer.
// Function : a start loads the lane's job. Steps in order: the prefix groups of the recipe
//            (left_encode(rate), encoding chunks, strings from the message input or the key
//            port, fill to the block boundary; KMAC runs a second group for the key), the
//            message words, right_encode(L) (KMAC tail), the padding words. Each step offers
//            a chunk of 0..8 bytes to the packer (7 bytes held), which yields one pad word
//            (message byte order) when it holds 8; the padding words come from hce_pad_fin.
//            The lane steps only when the top selects it (go_i); it offers a step (can_go_o)
//            when it has work, its block is not complete, it is not held or flushed, its
//            input word is there and, for a padding word, the byte count is final.
// Latency  : one step per selected cycle; a pad word built in cycle t is written by stage 2
//            in t+1.
// Handshake: seq_take_o / key_take_o: the offered input word is used up by this step (the
//            top raises ready with go_i). blk_ready_o rises with the block's last pad word
//            and stays until taken_i or flush_i; the lane steps no further until then.
module hce_pad_lane
  import hce_pkg::*;
  import hce_cluster_pkg::*;
  import hce_pad_pkg::*;
#(
    parameter int unsigned LANE          = 0,  // index of the lane (key words carry it)
    parameter bit          MASKED_KECCAK = 0   // key share-1 packer (units/masking)
) (
    input  logic                        clk_i,         // eclk
    input  logic                        rst_ni,        // eclk reset, active low
    // Controller
    input  logic                        start_i,       // the lane starts job_i
    input  hce_pad_job_t                job_i,         // job
    input  logic                        flush_i,       // drop the job
    input  logic                        taken_i,       // block captured by the core
    input  logic                        hold_i,        // the lane's half is still in use
    output logic                        blk_ready_o,   // block complete in the buffer
    output logic                        blk_final_o,   // it is the job's last
    output logic                        busy_o,        // a step is left
    // Lane selection
    output logic                        can_go_o,      // a step is possible
    input  logic                        go_i,          // the step is taken this cycle
    // Message input (sequencer)
    input  logic                        seq_valid_i,   // word offered
    input  hce_byte_word_t              seq_word_i,    // word
    output logic                        seq_take_o,    // the step uses the word up
    // Key port
    input  logic                        key_valid_i,   // key word offered (any lane)
    input  hce_key_word_t               key_word_i,    // key word, lane tag
    input  logic           [WORD_W-1:0] key_data1_i,   // its key share 1 (MASKED_KECCAK)
    output logic                        key_take_o,    // the step uses the word up
    output logic                        key_due_o,     // KMAC: the key group comes next
    // Restore writes of this lane
    input  logic                        rs_tail_i,     // word index, packer, suffix
    input  logic                        rs_cnt_lo_i,   // byte count bits 63:0
    input  logic                        rs_cnt_hi_i,   // byte count bits 127:64
    input  hce_pad_rs_t                 rs_i,          // restore write
    // Stage 2
    output logic                        emit_o,        // pad word built this cycle
    output logic           [WORD_W-1:0] emit_word_o,   // pad word, message byte order
    output logic           [WORD_W-1:0] emit_word1_o,  // its share 1 (key bytes, else 0)
    output logic           [       4:0] widx_o,        // its index in the block
    output hce_pad_kind_e               kind_o,        // buffer format
    // Save
    output hce_pad_sess_t               sess_o         // count, partial block
);

  if (LANE >= LANES) begin : gen_lane_chk
    $error("hce_pad_lane: LANE must be below LANES");
  end

  // Control state
  hce_pad_phase_e phase_q;
  hce_pad_phase_e phase_d;
  logic blk_full_q;  // the block's last word is built; wait for the take
  logic blk_full_d;
  logic ready_q;  // the block's last word is written now or was before
  logic final_q;
  logic started_q;  // FIN: the 0x80 / suffix byte is placed
  logic started_d;
  logic len_ok_q;  // FIN, SHA-2: the length fits in the current block
  logic len_ok_d;
  logic more_q;  // KMAC: the key group follows the first group
  logic fill_all_q;  // the group wrote no byte: fill a whole block

  // Job and recipe registers (enables only)
  hce_alg_e alg_q;
  hce_pad_kind_e kind_q;
  logic src_empty_q;
  logic part_q;
  logic kmac_tail_q;
  logic [KEY_BYTES_W-1:0] key_len_q;
  hce_pfx_recipe_t rcp_q;  // recipe of the current prefix group
  hce_pad_enc_t enc0_q;
  hce_pad_enc_t enc1_q;
  hce_pad_enc_t tail_q;  // right_encode(L)
  logic [4:0] last_idx_q;  // index of the block's last pad word
  logic [7:0] suffix_q;  // Keccak domain suffix byte
  // Step datapath registers
  logic [4:0] widx_q;  // next pad word index in the block
  logic [4:0] widx_d;
  logic [55:0] hold_q;  // packer: bytes waiting for a full word
  logic [55:0] hold_d;
  logic [2:0] hold_n_q;
  logic [2:0] hold_n_d;
  logic [2:0] in_off_q;  // bytes of the current input word already used
  logic [2:0] in_off_d;
  logic [15:0] rem_q;  // bytes left of the current string
  logic [15:0] rem_d;

  // Start decode
  hce_pfx_recipe_t start_rcp;
  logic start_pfx;
  hce_pad_phase_e start_phase;
  hce_pad_phase_e start_after;
  logic start_blank;
  // Step
  hce_pad_phase_e pfx_next;
  hce_pad_phase_e after_pfx;
  hce_pad_phase_e after_msg;
  logic is_str;
  logic str_key;
  logic key_mine;
  logic in_valid;
  hce_byte_word_t in_word;
  logic [3:0] avail;
  logic [3:0] take;
  logic [WORD_W-1:0] shifted;
  logic [WORD_W-1:0] chunk;
  logic [3:0] chunk_n;
  logic use_packer;
  logic [119:0] merged;
  logic [3:0] total;
  logic blk_end;
  logic [WORD_W-1:0] fin_word;
  logic fin_final;
  logic len_fits;
  logic [WORD_W-1:0] step_word;
  logic step_emit;
  logic step_final;
  logic seq_take;
  logic key_take;
  logic grp_next;
  logic [3:0] cnt_inc;
  logic cnt_en;
  logic [2*WORD_W-1:0] cnt;
  logic carry_pending;

  // -------------------------------------------------------------------------------------------
  // Start: first step of the job
  // -------------------------------------------------------------------------------------------
  assign start_rcp = first_recipe(job_i.pfx, job_i.mac, job_i.key_len, job_i.s_len);
  assign start_pfx = (job_i.mac != PAD_MAC_NONE) || job_i.pfx.enable;
  assign start_after = !job_i.src_empty ? PH_MSG : job_i.part ? PH_IDLE :
      job_i.kmac_tail ? PH_TAIL : PH_FIN;
  assign start_phase = !start_pfx ? start_after : start_rcp.enc_rate ? PH_ENC_RATE : pfx_after(
      PH_IDLE, start_rcp.enc0, (start_rcp.len0 != '0), start_rcp.enc1, (start_rcp.len1 != '0)
  );
  // A recipe that writes no byte before the fill (HMAC with an empty key) still fills one
  // whole block.
  assign start_blank = !start_rcp.enc_rate && !start_rcp.enc0 && !start_rcp.enc1 &&
      (start_rcp.len0 == '0) && (start_rcp.len1 == '0);

  // -------------------------------------------------------------------------------------------
  // Step of the current phase
  // -------------------------------------------------------------------------------------------
  assign pfx_next = pfx_after(
      phase_q, rcp_q.enc0, (rcp_q.len0 != '0), rcp_q.enc1, (rcp_q.len1 != '0)
  );
  assign after_msg = part_q ? PH_IDLE : kmac_tail_q ? PH_TAIL : PH_FIN;
  assign after_pfx = !src_empty_q ? PH_MSG : after_msg;
  assign is_str = (phase_q == PH_STR0) || (phase_q == PH_STR1);
  assign str_key = is_str && (rcp_q.src == PFX_SRC_KEY);
  assign key_mine = key_valid_i && (key_word_i.lane == LANE_ID_W'(LANE));
  assign in_word = str_key ? key_word_i.word : seq_word_i;
  assign blk_end = (widx_q == last_idx_q);

  always_comb begin
    in_valid = 1'b1;
    if (str_key) begin
      in_valid = key_mine;
    end else if (is_str || (phase_q == PH_MSG)) begin
      in_valid = seq_valid_i;
    end
  end

  assign can_go_o = (phase_q != PH_IDLE) && !blk_full_q && !hold_i && !flush_i && in_valid &&
      !((phase_q == PH_FIN) && carry_pending);

  // String bytes: the rest of the input word, at most the bytes left of the string.
  always_comb begin
    avail   = in_word.nbytes - {1'b0, in_off_q};
    take    = (rem_q < 16'(avail)) ? rem_q[3:0] : avail;
    shifted = bytes_down(in_word.data, in_off_q);
  end

  // Chunk of this step into the packer.
  always_comb begin
    chunk      = '0;
    chunk_n    = '0;
    use_packer = 1'b1;
    case (phase_q)
      PH_ENC_RATE: begin
        chunk   = {48'd0, alg_block_bytes(alg_q), 8'd1};
        chunk_n = 4'd2;
      end
      PH_ENC0: begin
        chunk   = {16'd0, enc0_q.data};
        chunk_n = enc0_q.nbytes;
      end
      PH_ENC1: begin
        chunk   = {16'd0, enc1_q.data};
        chunk_n = enc1_q.nbytes;
      end
      PH_STR0, PH_STR1: begin
        chunk   = (shifted ^ {WORD_BYTES{rcp_q.xor_byte}}) & byte_mask(take);
        chunk_n = take;
      end
      PH_FILL: begin
        chunk_n = (hold_n_q != '0) ? 4'd8 - {1'b0, hold_n_q} :
            ((widx_q != '0) || fill_all_q) ? 4'd8 : 4'd0;
        chunk = {WORD_BYTES{rcp_q.fill_byte}} & byte_mask(chunk_n);
      end
      // Message words (bytes above nbytes are zero) behind the packer's held bytes.
      PH_MSG: begin
        chunk   = seq_word_i.data;
        chunk_n = seq_word_i.nbytes;
      end
      PH_TAIL: begin
        chunk   = {16'd0, tail_q.data};
        chunk_n = tail_q.nbytes;
      end
      default: use_packer = 1'b0;
    endcase
  end

  assign merged = {64'd0, hold_q} | bytes_up(chunk, hold_n_q);
  assign total  = {1'b0, hold_n_q} + chunk_n;

  hce_pad_fin u_fin (
      .kind_i    (kind_q),
      .hold_i    (hold_q),
      .hold_n_i  (hold_n_q),
      .started_i (started_q),
      .len_ok_i  (len_ok_q),
      .widx_i    (widx_q),
      .blk_end_i (blk_end),
      .suffix_i  (suffix_q),
      .cnt_i     (cnt[2*WORD_W-4:0]),
      .word_o    (fin_word),
      .final_o   (fin_final),
      .len_fits_o(len_fits)
  );

  // The step: word built, bytes counted, inputs taken, next phase.
  always_comb begin
    step_word  = merged[WORD_W-1:0];
    step_emit  = use_packer && total[3];
    step_final = 1'b0;
    cnt_inc    = step_emit ? 4'd8 : 4'd0;
    phase_d    = phase_q;
    started_d  = started_q;
    len_ok_d   = len_ok_q;
    in_off_d   = in_off_q;
    rem_d      = rem_q;
    seq_take   = 1'b0;
    key_take   = 1'b0;
    grp_next   = 1'b0;
    case (phase_q)
      PH_ENC_RATE, PH_ENC0, PH_ENC1: begin
        phase_d = pfx_next;
      end
      PH_STR0, PH_STR1: begin
        rem_d = rem_q - 16'(take);
        if (take == avail) begin
          in_off_d = '0;
          seq_take = !str_key;
          key_take = str_key;
        end else begin
          in_off_d = in_off_q + take[2:0];
        end
        if (rem_q == 16'(take)) begin
          phase_d = pfx_next;
        end
      end
      // The block is full: the KMAC key group follows, or the message.
      PH_FILL: begin
        if (chunk_n == '0) begin
          grp_next = more_q;
          phase_d  = more_q ? PH_ENC_RATE : after_pfx;
        end
      end
      // The packer emits a word whenever it holds 8 bytes; after the last word a final
      // part pads from the held bytes, a non-final part stops and keeps them.
      PH_MSG: begin
        seq_take = 1'b1;
        cnt_inc  = seq_word_i.nbytes;
        if (seq_word_i.last) begin
          phase_d   = after_msg;
          started_d = 1'b0;
        end
      end
      PH_TAIL: begin
        cnt_inc   = chunk_n;
        phase_d   = PH_FIN;
        started_d = 1'b0;
      end
      PH_FIN: begin
        step_emit  = 1'b1;
        step_word  = fin_word;
        step_final = fin_final;
        started_d  = 1'b1;
        phase_d    = fin_final ? PH_IDLE : PH_FIN;
        if (!started_q) begin
          len_ok_d = len_fits;
        end else if (blk_end) begin
          len_ok_d = 1'b1;
        end
      end
      default: ;
    endcase
    // The string counter is loaded on entry to a string step.
    if ((phase_d == PH_STR0) && (phase_q != PH_STR0)) begin
      rem_d = rcp_q.len0;
    end else if ((phase_d == PH_STR1) && (phase_q != PH_STR1)) begin
      rem_d = rcp_q.len1;
    end
  end

  // Packer and word index.
  always_comb begin
    hold_d     = hold_q;
    hold_n_d   = hold_n_q;
    widx_d     = widx_q;
    blk_full_d = blk_full_q;
    if (go_i && use_packer) begin
      hold_d   = total[3] ? merged[119:64] : merged[55:0];
      hold_n_d = total[2:0];
    end
    // The first padding word takes the held message bytes.
    if (go_i && (phase_q == PH_FIN) && !started_q) begin
      hold_d   = '0;
      hold_n_d = '0;
    end
    if (emit_o) begin
      widx_d     = blk_end ? '0 : widx_q + 1'b1;
      blk_full_d = blk_end;
    end
    if (taken_i || flush_i) begin
      blk_full_d = 1'b0;
    end
  end

  assign emit_o = go_i && step_emit;
  assign cnt_en = go_i && (cnt_inc != '0);

  // -------------------------------------------------------------------------------------------
  // Byte counter
  // -------------------------------------------------------------------------------------------
  hce_pad_cnt u_cnt (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (start_i && !job_i.resume && !job_i.rebase),
      .rebase_i       (start_i && job_i.rebase),
      .rs_lo_i        (rs_cnt_lo_i),
      .rs_hi_i        (rs_cnt_hi_i),
      .rs_data_i      (rs_i.data),
      .inc_en_i       (cnt_en),
      .inc_i          (cnt_inc),
      .cnt_o          (cnt),
      .carry_pending_o(carry_pending)
  );

  // -------------------------------------------------------------------------------------------
  // Control state
  // -------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q    <= PH_IDLE;
      blk_full_q <= 1'b0;
      ready_q    <= 1'b0;
      final_q    <= 1'b0;
      started_q  <= 1'b0;
      len_ok_q   <= 1'b0;
      more_q     <= 1'b0;
      fill_all_q <= 1'b0;
    end else begin
      blk_full_q <= blk_full_d;
      if (flush_i) begin
        phase_q <= PH_IDLE;
      end else if (start_i) begin
        phase_q    <= start_phase;
        started_q  <= 1'b0;
        len_ok_q   <= 1'b1;
        more_q     <= (job_i.mac == PAD_MAC_KMAC);
        fill_all_q <= start_pfx && start_blank;
      end else if (go_i) begin
        phase_q   <= phase_d;
        started_q <= started_d;
        len_ok_q  <= len_ok_d;
        if (grp_next) begin
          more_q <= 1'b0;
        end
        if (emit_o) begin
          fill_all_q <= 1'b0;
        end
      end
      // Ready from stage 1's last word of the block: it is offered in the cycle stage 2
      // writes that word. A CORE_BLOCK granted in that cycle enters the controller's command
      // register at its end, so the core captures the buffer a cycle later at the earliest,
      // when the write has landed. A flush in the write cycle drops the word and clears
      // ready; the lane's kill also drops whatever the core does with that block.
      if (taken_i || flush_i) begin
        ready_q <= 1'b0;
      end else if (emit_o && blk_end) begin
        ready_q <= 1'b1;
        final_q <= step_final;
      end
    end
  end

  // -------------------------------------------------------------------------------------------
  // Datapath registers
  // -------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      alg_q       <= job_i.alg;
      kind_q      <= kind_of(job_i.alg);
      last_idx_q  <= 5'(alg_block_bytes(job_i.alg) >> 3) - 5'd1;
      src_empty_q <= job_i.src_empty;
      part_q      <= job_i.part;
      kmac_tail_q <= job_i.kmac_tail;
      key_len_q   <= job_i.key_len;
      tail_q      <= right_encode_bits(job_i.kmac_l);
    end
    // Recipe of the first group at the start; the KMAC key group after the first fill.
    if (start_i) begin
      rcp_q  <= start_rcp;
      enc0_q <= first_enc0(job_i.pfx.len0, job_i.mac);
      enc1_q <= first_enc1(job_i.pfx.len1, job_i.mac, job_i.s_len);
    end else if (go_i && grp_next) begin
      rcp_q  <= kmac_key_recipe(key_len_q);
      enc0_q <= left_encode_bits(16'(key_len_q));
    end
    if (start_i) begin
      rem_q <= (start_rcp.len0 != '0) ? start_rcp.len0 : start_rcp.len1;
    end else if (go_i) begin
      rem_q <= rem_d;
    end
    // A resumed session part keeps the partial block and the count of its lane; a restore
    // loads them while the lane is held (the lane steps only after the restore). A rebase
    // start begins a new message at a block boundary.
    if ((start_i && (!job_i.resume || job_i.rebase)) || flush_i) begin
      widx_q   <= '0;
      hold_q   <= '0;
      hold_n_q <= '0;
      in_off_q <= '0;
    end else if (rs_tail_i) begin
      widx_q   <= rs_i.widx;
      hold_q   <= rs_i.data[55:0];
      hold_n_q <= rs_i.nbytes;
      in_off_q <= '0;
    end else if (go_i) begin
      widx_q   <= widx_d;
      hold_q   <= hold_d;
      hold_n_q <= hold_n_d;
      in_off_q <= in_off_d;
    end
    // KMAC always pads with the cSHAKE suffix: the plain-SHAKE flag is ignored with a MAC
    // prefix and, in a restored final part, with the KMAC tail.
    if (start_i && !job_i.resume) begin
      suffix_q <= suffix_of(job_i.alg, job_i.xof_plain && (job_i.mac == PAD_MAC_NONE));
    end else if (rs_tail_i && (kind_q == KIND_KECCAK)) begin
      suffix_q <= suffix_of(alg_q, rs_i.plain && !kmac_tail_q);
    end
  end

  assign busy_o      = (phase_q != PH_IDLE);
  assign blk_ready_o = ready_q;
  assign blk_final_o = final_q;
  assign seq_take_o  = seq_take;
  assign key_take_o  = key_take;
  // The KMAC key is fetched only once the first group (N and S) is filling its last block, so
  // no key beat waits in the cluster while the customization string is read.
  assign key_due_o   = more_q && (phase_q == PH_FILL);
  assign emit_word_o = step_word;

  // -------------------------------------------------------------------------------------------
  // Share 1 (MASKED_KECCAK): a second packer beside the first, fed only with the key's share-1
  // bytes (zero for every other byte, so the constant XORs, encodings and padding stay in share
  // 0). It shifts and holds under the same byte counts as the first, so a key byte's two
  // shares land at one block position and no gate sees both.
  // -------------------------------------------------------------------------------------------
  if (MASKED_KECCAK) begin : gen_share1
    logic [55:0] hold1_q;
    logic [55:0] hold1_d;
    logic [WORD_W-1:0] chunk1;
    logic [119:0] merged1;

    assign chunk1  = str_key ? (bytes_down(key_data1_i, in_off_q) & byte_mask(take)) : '0;
    assign merged1 = {64'd0, hold1_q} | bytes_up(chunk1, hold_n_q);

    always_comb begin
      hold1_d = hold1_q;
      if (go_i && use_packer) begin
        hold1_d = total[3] ? merged1[119:64] : merged1[55:0];
      end
      if (go_i && (phase_q == PH_FIN) && !started_q) begin
        hold1_d = '0;
      end
    end

    // A restore loads share 0's partial block only: a restored job is not masked.
    always_ff @(posedge clk_i) begin
      if ((start_i && (!job_i.resume || job_i.rebase)) || flush_i || rs_tail_i) begin
        hold1_q <= '0;
      end else if (go_i) begin
        hold1_q <= hold1_d;
      end
    end

    assign emit_word1_o = (phase_q == PH_FIN) ? '0 : merged1[WORD_W-1:0];
  end else begin : gen_no_share1
    logic unused_data1;

    assign unused_data1 = ^key_data1_i;
    assign emit_word1_o = '0;
  end
  assign widx_o        = widx_q;
  assign kind_o        = kind_q;
  assign sess_o.cnt    = cnt;
  assign sess_o.widx   = widx_q;
  assign sess_o.hold_n = hold_n_q;
  assign sess_o.hold   = hold_q;

endmodule
