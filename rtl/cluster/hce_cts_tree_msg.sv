// hce_cts_tree_msg: pass-message builder of one lane of the tree sequencer.
// Function : reads the job's template (TMPL_WORDS 64-bit words, byte 0 in bits 7:0) from the
//            tree sequencer's shared template RAM, one word ahead of the merge. A pass start reads the left and then the right child (node_len bytes each) from the node
//            stack, packs them into one byte stream aligned to child_off, and sends the
//            template words with the children, the height byte at height_off and the 32-bit
//            big-endian index at index_off patched in (index over height over children), one
//            word per cycle, msg_len bytes, last on the final word. The right child's slot is
//            freed once its last read is issued (the left slot takes the pass's feedback).
// Latency  : a word with child bytes leaves 4 cycles after the start at the earliest (RAM read
//            in the start cycle, result register, aligner, output register; the child FIFO
//            holds only results the aligner cannot take yet), template words before it from
//            the cycle after the start; then one word per cycle while the padding unit takes.
// Handshake: valid/ready on pad_*; RAM reads request/grant against a child FIFO credit, so a
//            result always has room. err_o pulses on a child word with a double-bit error.
//            kill_i drops the message; busy_o stays high until every read result is back.
module hce_cts_tree_msg
  import hce_pkg::*;
  import hce_cluster_pkg::*;
#(
    parameter int unsigned STACK_ENTRIES = 64,
    parameter int unsigned NODE_WORDS = 8,
    parameter int unsigned TMPL_WORDS = 32,
    localparam int unsigned SLOT_W = $clog2(STACK_ENTRIES),
    localparam int unsigned WIDX_W = $clog2(NODE_WORDS),
    localparam int unsigned RAM_ADDR_W = SLOT_W + WIDX_W,
    localparam int unsigned TIDX_W = $clog2(TMPL_WORDS)
) (
    input  logic                            clk_i,         // eclk
    input  logic                            rst_ni,        // async reset, active low
    // Job constants (stable while a job runs)
    input  logic           [           7:0] tmpl_len_i,    // template bytes, 1..8*TMPL_WORDS
    input  logic           [           7:0] child_off_i,   // offset of the left child
    input  logic           [           7:0] height_off_i,  // offset of the height, FF = none
    input  logic           [           7:0] index_off_i,   // offset of the index, FF = none
    input  logic           [           7:0] node_len_i,    // node bytes, 1..8*NODE_WORDS
    // Template RAM read (shared: request/grant, data the cycle after the grant)
    output logic                            tmpl_req_o,    // read request
    output logic           [    TIDX_W-1:0] tmpl_idx_o,    // its word index
    input  logic                            tmpl_gnt_i,    // read issued
    input  logic           [    WORD_W-1:0] tmpl_data_i,   // word, the cycle after the grant
    // Pass start
    input  logic                            start_i,       // a pass starts (message idle)
    input  logic           [    SLOT_W-1:0] left_slot_i,   // left child
    input  logic           [    SLOT_W-1:0] right_slot_i,  // right child
    input  logic           [           7:0] height_i,      // node height
    input  logic           [          31:0] index_i,       // node index
    input  logic                            kill_i,        // drop the message
    output logic                            busy_o,        // message or reads in flight
    // Node-stack reads
    output logic                            rd_req_o,      // read request
    output logic           [RAM_ADDR_W-1:0] rd_addr_o,     // word address
    input  logic                            rd_gnt_i,      // read issued
    input  logic                            rd_valid_i,    // result of a read of this port
    input  logic           [    WORD_W-1:0] rd_data_i,     // corrected word
    input  logic                            rd_uncorr_i,   // double-bit error
    input  logic           [          15:0] rd_addr_i,     // word address of the result
    // Slot release
    output logic                            free_valid_o,  // pulse: slot no longer read
    output logic           [    SLOT_W-1:0] free_slot_o,   // the slot
    // Message to the padding unit
    output logic                            pad_valid_o,   // word offered
    input  logic                            pad_ready_i,   // word taken
    output hce_byte_word_t                  pad_word_o,    // word
    // Errors
    output logic                            err_o,         // pulse: uncorrectable child word
    output logic           [          15:0] err_addr_o     // its RAM word address
);

  localparam int unsigned CHILD_FIFO_DEPTH = 4;
  localparam int unsigned CFIFO_CNT_W = $clog2(CHILD_FIFO_DEPTH + 1);
  localparam int unsigned CWORD_W = WORD_W + 4;

  if (TMPL_WORDS < 2 || (1 << TIDX_W) != TMPL_WORDS || TMPL_WORDS > 32) begin : gen_err_tmpl
    $error("hce_cts_tree_msg: TMPL_WORDS must be a power of two, 2..32");
  end
  if (NODE_WORDS != 8) begin : gen_err_node_words
    $error("hce_cts_tree_msg: NODE_WORDS must be 8 (one 64-byte entry)");
  end

  // Job-derived constants
  logic [4:0] msg_last_w;  // index of the final message word
  logic [3:0] msg_tail;  // bytes of the final message word
  logic [4:0] cw_first;  // first message word with child bytes
  logic [2:0] c_phase;  // byte of the left child's first byte in it
  logic [8:0] c_end;  // byte after the right child
  logic [4:0] cw_last;  // last message word with child bytes
  logic [2:0] node_last_w;  // index of a child's final word
  logic [3:0] node_tail;  // bytes in a child's final word

  // Pass registers
  logic [SLOT_W-1:0] left_q;
  logic [SLOT_W-1:0] right_q;
  logic [7:0] height_q;
  logic [127:0] idx_win_q;
  logic [15:0] idx_mask_q;
  logic active_q;
  // Read issue
  logic rd_active_q;
  logic rd_side_q;
  logic [WIDX_W-1:0] rd_w_q;
  logic [2:0] inflight_q;
  logic [2:0] inflight_d;
  logic credit_ok;
  logic rd_first;
  // Result side
  logic [WIDX_W-1:0] ret_w_q;
  logic cf_in_valid;
  logic ret_valid;
  logic [CWORD_W-1:0] in_word;
  logic [CWORD_W-1:0] cf_in_data;
  logic cf_out_valid;
  logic cf_out_ready;
  logic [CWORD_W-1:0] cf_out_data;
  logic [CFIFO_CNT_W-1:0] cf_count;
  logic [WORD_W-1:0] ret_mask;
  logic [3:0] ret_bytes;
  logic err_seen_q;
  // Aligner
  logic [127:0] hold_q;
  logic [127:0] hold_d;
  logic [4:0] cnt_q;
  logic [4:0] cnt_d;
  logic [4:0] cnt_emit;
  logic [4:0] consumed_q;
  logic all_in;
  logic al_valid;
  logic al_take;
  logic al_accept;
  logic [WORD_W-1:0] in_bytes;
  logic [3:0] in_n;
  // Merge and output
  logic [4:0] mw_q;
  logic need_child;
  logic [7:0] child_mask;
  logic out_load;
  logic out_free;
  hce_byte_word_t word_next;
  hce_byte_word_t pad_word_q;
  logic pad_valid_q;
  logic [WORD_W-1:0] merged;
  // Template word of the current message word: held, or arriving from the RAM this cycle
  logic tw_valid_q;
  logic tw_pend_q;
  logic tw_have;
  logic [WORD_W-1:0] tw_q;
  logic [WORD_W-1:0] tw_cur;

  // ---------------------------------------------------------------------------------------------
  // Job constants
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    msg_last_w  = 5'((tmpl_len_i - 8'd1) >> 3);
    msg_tail    = (tmpl_len_i[2:0] == 3'd0) ? 4'd8 : {1'b0, tmpl_len_i[2:0]};
    cw_first    = child_off_i[7:3];
    c_phase     = child_off_i[2:0];
    c_end       = {1'b0, child_off_i} + {node_len_i, 1'b0};
    cw_last     = 5'((c_end - 9'd1) >> 3);
    node_last_w = 3'((node_len_i - 8'd1) >> 3);
    node_tail   = (node_len_i[2:0] == 3'd0) ? 4'd8 : {1'b0, node_len_i[2:0]};
  end

  // ---------------------------------------------------------------------------------------------
  // Pass registers: children, height and the index window (the big-endian index shifted to
  // the byte phase of index_off, over two words)
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      left_q <= left_slot_i;
      right_q <= right_slot_i;
      height_q <= height_i;
      idx_win_q  <= {96'd0, index_i[7:0], index_i[15:8], index_i[23:16], index_i[31:24]}
                    << {index_off_i[2:0], 3'b000};
      idx_mask_q <= 16'h000F << index_off_i[2:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else if (kill_i) begin
      active_q <= 1'b0;
    end else if (start_i) begin
      active_q <= 1'b1;
    end else if (out_load && (mw_q == msg_last_w)) begin
      active_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Child reads: left words 0..node_last_w, then the right ones, each against a FIFO credit
  // (results in flight plus words stored below the depth)
  // ---------------------------------------------------------------------------------------------
  assign credit_ok = ({1'b0, inflight_q} + 4'(cf_count)) < 4'(CHILD_FIFO_DEPTH);
  // The left child's first word is read in the start cycle itself (the FIFO is empty then).
  assign rd_first = start_i & ~kill_i;
  assign rd_req_o = rd_first | (rd_active_q & credit_ok);
  assign rd_addr_o = rd_first ? {left_slot_i, WIDX_W'(0)} :
      {(rd_side_q ? right_q : left_q), rd_w_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_active_q <= 1'b0;
      rd_side_q   <= 1'b0;
      rd_w_q      <= '0;
    end else if (kill_i) begin
      rd_active_q <= 1'b0;
    end else if (start_i) begin
      rd_active_q <= 1'b1;
      rd_side_q   <= 1'b0;
      rd_w_q      <= '0;
      if (rd_gnt_i) begin
        if (node_last_w == '0) begin
          rd_side_q <= 1'b1;
        end else begin
          rd_w_q <= WIDX_W'(1);
        end
      end
    end else if (rd_gnt_i) begin
      if (rd_w_q == node_last_w) begin
        rd_w_q    <= '0;
        rd_side_q <= 1'b1;
        if (rd_side_q) begin
          rd_active_q <= 1'b0;
        end
      end else begin
        rd_w_q <= rd_w_q + 1'b1;
      end
    end
  end

  // The right child's last read frees its slot; a new owner writes it two cycles later at the
  // earliest, after this read has taken the word.
  assign free_valid_o = rd_gnt_i & ~start_i & rd_side_q & (rd_w_q == node_last_w) & ~kill_i;
  assign free_slot_o  = right_q;

  always_comb begin
    inflight_d = inflight_q;
    if (rd_gnt_i) begin
      inflight_d = inflight_d + 3'd1;
    end
    if (rd_valid_i) begin
      inflight_d = inflight_d - 3'd1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Results into the child FIFO with their byte count (a child's final word is masked to it)
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_w_q    <= '0;
      err_seen_q <= 1'b0;
    end else if (start_i) begin
      ret_w_q    <= '0;
      err_seen_q <= 1'b0;
    end else if (rd_valid_i && active_q) begin
      if (rd_uncorr_i) begin
        err_seen_q <= 1'b1;
      end
      if (ret_w_q == node_last_w) begin
        ret_w_q <= '0;
      end else begin
        ret_w_q <= ret_w_q + 1'b1;
      end
    end
  end

  assign ret_bytes = (ret_w_q == node_last_w) ? node_tail : 4'd8;

  always_comb begin
    for (int b = 0; b < WORD_BYTES; b++) begin
      ret_mask[8*b+:8] = (4'(b) < ret_bytes) ? 8'hFF : 8'h00;
    end
  end

  // A result goes straight to the aligner when the FIFO is empty and the aligner takes it;
  // otherwise it waits in the FIFO behind the words before it.
  assign ret_valid   = rd_valid_i & active_q;
  assign cf_in_valid = ret_valid & ~(al_accept & ~cf_out_valid);
  assign cf_in_data  = {ret_bytes, rd_data_i & ret_mask};

  hce_sync_fifo #(
      .WIDTH(CWORD_W),
      .DEPTH(CHILD_FIFO_DEPTH)
  ) u_child_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cf_in_valid),
      .in_ready_o (),
      .in_data_i  (cf_in_data),
      .out_valid_o(cf_out_valid),
      .out_ready_i(cf_out_ready),
      .out_data_o (cf_out_data),
      .count_o    (cf_count)
  );

  assign err_o        = rd_valid_i & active_q & rd_uncorr_i & ~err_seen_q;
  assign err_addr_o   = rd_addr_i;

  // ---------------------------------------------------------------------------------------------
  // Aligner: the children as one byte stream, byte k at message byte child_off + k. hold_q has
  // cnt_q bytes (the first c_phase of a pass are placeholders); a word leaves when it holds 8
  // bytes, or the rest once every child word is in.
  // ---------------------------------------------------------------------------------------------
  assign all_in       = (consumed_q == ({1'b0, node_last_w, 1'b1} + 5'd1));
  assign al_valid     = active_q & ((cnt_q >= 5'd8) | (all_in & (cnt_q != 5'd0)));
  assign cnt_emit     = al_take ? ((cnt_q >= 5'd8) ? (cnt_q - 5'd8) : 5'd0) : cnt_q;
  assign in_word      = cf_out_valid ? cf_out_data : cf_in_data;
  assign in_bytes     = in_word[WORD_W-1:0];
  assign in_n         = in_word[CWORD_W-1:WORD_W];
  assign al_accept    = active_q & (cf_out_valid | ret_valid) & ~all_in & (cnt_emit <= 5'd8);
  assign cf_out_ready = (al_accept & cf_out_valid) | ~active_q;

  always_comb begin
    hold_d = al_take ? {64'd0, hold_q[127:64]} : hold_q;
    cnt_d  = cnt_emit;
    if (al_accept) begin
      hold_d = hold_d | ({64'd0, in_bytes} << {cnt_emit[3:0], 3'b000});
      cnt_d  = cnt_emit + {1'b0, in_n};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_q      <= '0;
      consumed_q <= '0;
    end else if (start_i) begin
      cnt_q      <= {2'b00, child_off_i[2:0]};
      consumed_q <= '0;
    end else if (active_q) begin
      cnt_q <= cnt_d;
      if (al_accept) begin
        consumed_q <= consumed_q + 5'd1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      hold_q <= '0;
    end else if (active_q) begin
      hold_q <= hold_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Merge: template word, child bytes, height byte, index bytes; one word per cycle
  // ---------------------------------------------------------------------------------------------
  assign need_child = (mw_q >= cw_first) & (mw_q <= cw_last);

  // Template words: the word of the message word in mw_q is requested at the start (word 0)
  // and in the cycle its predecessor leaves, so a granted read keeps one word per cycle; a
  // read not granted is asked again while the word is missing.
  assign tw_have = tw_valid_q | tw_pend_q;
  assign tw_cur = tw_pend_q ? tmpl_data_i : tw_q;
  assign tmpl_req_o = (start_i & ~kill_i) |
      (active_q & ~kill_i & (out_load ? (mw_q != msg_last_w) : ~tw_have));
  assign tmpl_idx_o = start_i ? '0 : TIDX_W'(out_load ? (mw_q + 5'd1) : mw_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tw_valid_q <= 1'b0;
      tw_pend_q  <= 1'b0;
    end else if (kill_i) begin
      tw_valid_q <= 1'b0;
      tw_pend_q  <= 1'b0;
    end else begin
      tw_pend_q <= tmpl_gnt_i;
      if (start_i || out_load) begin
        tw_valid_q <= 1'b0;
      end else if (tw_pend_q) begin
        tw_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (tw_pend_q) begin
      tw_q <= tmpl_data_i;
    end
  end

  always_comb begin
    for (int b = 0; b < WORD_BYTES; b++) begin
      child_mask[b] = need_child &
          ((mw_q != cw_first) | (3'(b) >= c_phase)) &
          ((mw_q != cw_last) | (c_end[2:0] == 3'd0) | (3'(b) < c_end[2:0]));
    end
  end

  always_comb begin
    merged = tw_cur;
    for (int b = 0; b < WORD_BYTES; b++) begin
      if (child_mask[b]) begin
        merged[8*b+:8] = hold_q[8*b+:8];
      end
      if ((height_off_i != 8'hFF) && (mw_q == 5'(height_off_i[7:3])) &&
          (3'(b) == height_off_i[2:0])) begin
        merged[8*b+:8] = height_q;
      end
      if ((index_off_i != 8'hFF) && (mw_q == 5'(index_off_i[7:3])) && idx_mask_q[b]) begin
        merged[8*b+:8] = idx_win_q[8*b+:8];
      end
      if ((index_off_i != 8'hFF) && ({1'b0, mw_q} == {1'b0, index_off_i[7:3]} + 6'd1) &&
          idx_mask_q[8+b]) begin
        merged[8*b+:8] = idx_win_q[64+8*b+:8];
      end
    end
  end

  always_comb begin
    word_next        = '0;
    word_next.data   = merged;
    word_next.nbytes = (mw_q == msg_last_w) ? msg_tail : 4'd8;
    word_next.last   = (mw_q == msg_last_w);
  end

  assign out_free = ~pad_valid_q | pad_ready_i;
  assign out_load = active_q & out_free & tw_have & (~need_child | al_valid);
  assign al_take  = out_load & need_child;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pad_valid_q <= 1'b0;
      mw_q        <= '0;
    end else if (kill_i) begin
      pad_valid_q <= 1'b0;
    end else begin
      if (start_i) begin
        mw_q <= '0;
      end else if (out_load) begin
        mw_q <= mw_q + 5'd1;
      end
      if (out_load) begin
        pad_valid_q <= 1'b1;
      end else if (pad_ready_i) begin
        pad_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load) begin
      pad_word_q <= word_next;
    end
  end

  assign pad_valid_o = pad_valid_q;
  assign pad_word_o  = pad_word_q;
  assign busy_o      = active_q | pad_valid_q | (inflight_q != '0) | cf_out_valid | tw_pend_q;

endmodule
