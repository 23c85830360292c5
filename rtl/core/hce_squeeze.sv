// hce_squeeze: digest truncation, XOF output and byte-order conversion of one core cluster.
// Function : takes a copy of the core's digest words (SHA-2 H0..H7, Keccak rate lanes 0..20)
//            as soon as its copy register is free, so the core can start the next permutation
//            at once. With the matching command it reads the copy in output byte order
//            (SHA-2: big-endian bytes of H0, H1, ...; SHA-224/256: the 32-bit words of the
//            command's lane; Keccak: little-endian bytes of lanes 0, 1, ...; the reorder is
//            applied to the one word selected per cycle), drops skip bytes and emits nbytes
//            bytes as OUT_DATA
//            words, byte 0 in bits 7:0, 8 bytes per word except the last. burst_end marks every
//            OUT_BURST_WORDS-th word of a command and its last word; done_o pulses when that
//            last word transfers. out_fb_o and out_lane_o give the fb bit and the lane of the
//            command of the word on out_o (feedback words go to the chain and tree sequencer).
//            MASKED_KECCAK: a second copy register holds share 1; the shares of a word meet
//            only after the byte select and the byte-count mask, as the word enters out_o.
// Latency  : first word registered on out_o one cycle after both the copy and the command are
//            in their registers (two cycles after the copy transfer when the command is
//            there); one cycle more when skip is not a multiple of 8 (the word at the byte
//            pointer is read into a register first); then one word per cycle.
// Handshake: cmd, dig and out valid/ready; out_o is a registered stage that loads while empty
//            or transferring, so out_ready_i low never loses or repeats a word.
module hce_squeeze
  import hce_pkg::*;
#(
    parameter bit MASKED_KECCAK = 0  // digest copies of masked jobs come as two shares
) (
    input logic clk_i,  // eclk
    input logic rst_ni,  // eclk reset, active low
    // Squeeze command from the cluster controller
    input logic cmd_valid_i,  // command offered
    output logic cmd_ready_o,  // command taken
    input hce_sqz_cmd_t cmd_i,  // lane, algorithm, skip, nbytes
    // Digest copy from the core
    input logic dig_valid_i,  // digest words valid
    output logic dig_ready_o,  // copy register free
    input logic [BLK_WORDS-1:0][WORD_W-1:0] dig_words_i,  // H0..H7 or lanes 0..20
    input logic [BLK_WORDS-1:0][WORD_W-1:0] dig_shr1_i,  // share 1 (masked job)
    // Output words to the output arbiter
    output logic out_valid_o,  // output word valid
    input logic out_ready_i,  // output word taken
    output hce_out_word_t out_o,  // DATA word
    output logic out_fb_o,  // ... of an fb command
    output logic [LANE_ID_W-1:0] out_lane_o,  // ... command's lane
    output logic done_o  // last word of a command taken
);

  localparam int unsigned HALF_W = WORD_W / 2;
  localparam int unsigned WIDX_W = $clog2(BLK_WORDS + 1);
  localparam int unsigned BURST_W = $clog2(OUT_BURST_WORDS);
  localparam int unsigned SHA2_WORDS = 8;  // H0..H7
  localparam logic [BURST_W-1:0] BURST_LAST = BURST_W'(OUT_BURST_WORDS - 1);

  if (OUT_BURST_WORDS != (1 << BURST_W)) begin : gen_burst_err
    $error("hce_squeeze: OUT_BURST_WORDS must be a power of two");
  end

  function automatic logic [WORD_W-1:0] bswap64(logic [WORD_W-1:0] x);
    logic [WORD_W-1:0] y;
    for (int unsigned b = 0; b < WORD_BYTES; b++) begin
      y[8*b+:8] = x[WORD_W-8-8*b+:8];
    end
    return y;
  endfunction

  function automatic logic [HALF_W-1:0] bswap32(logic [HALF_W-1:0] x);
    return {x[7:0], x[15:8], x[23:16], x[31:24]};
  endfunction

  // Copy register
  logic [BLK_WORDS-1:0][WORD_W-1:0] copy_q;
  logic copy_full_q;
  logic copy_full_d;
  logic dig_take;
  // Command register
  hce_sqz_cmd_t cmd_q;
  logic cmd_full_q;
  logic cmd_full_d;
  logic cmd_take;
  logic emitting;  // copy and command present
  // Output pointer
  logic [7:0] rd_byte_q;
  logic [7:0] rd_byte_d;
  logic [7:0] left_q;
  logic [7:0] left_d;
  logic [BURST_W-1:0] burst_cnt_q;
  logic [BURST_W-1:0] burst_cnt_d;
  // Output word
  logic out_load;
  logic word_last;
  logic [3:0] word_nbytes;
  logic [WIDX_W-1:0] word_idx;
  logic aligned;  // the byte pointer is on a word boundary
  logic prime;  // unaligned: this cycle reads the word at the byte pointer into lo_q
  logic primed_q;  // lo_q holds the word at the byte pointer
  logic primed_d;
  logic [WIDX_W-1:0] sel_idx;  // the one copy word read this cycle
  logic [WORD_W-1:0] sel_raw;
  logic [WORD_W-1:0] sel_pair;  // SHA-224/256: the lane's halves of words 2 sel_idx, +1
  logic [WORD_W-1:0] sel_word;  // ... in output byte order
  logic [WORD_W-1:0] lo_q;  // unaligned: the word at the byte pointer
  logic [2*WORD_W-1:0] word_pair;
  logic [WORD_W-1:0] word_data;
  logic [WORD_W-1:0] word_data1;  // share 1 of the word (zero without MASKED_KECCAK)
  logic out_valid_q;
  logic out_valid_d;
  hce_out_word_t out_q;
  hce_out_word_t out_d;
  logic out_last_q;
  logic out_fb_q;
  logic [LANE_ID_W-1:0] out_lane_q;

  // ---------------------------------------------------------------------------------------------
  // Command and copy handshakes
  // ---------------------------------------------------------------------------------------------
  assign cmd_ready_o = !cmd_full_q;
  assign cmd_take = cmd_valid_i && cmd_ready_o;
  assign dig_ready_o = !copy_full_q;
  assign dig_take = dig_valid_i && dig_ready_o;
  assign emitting = copy_full_q && cmd_full_q;
  assign aligned = (rd_byte_q[2:0] == 3'd0);
  assign prime = emitting && !aligned && !primed_q;
  assign out_load = emitting && !prime && (!out_valid_q || out_ready_i);
  assign word_last = (left_q <= 8'd8);

  // The copy and the command are released when the command's last word enters out_o. The
  // command register takes a command only while empty, so a take never meets an output load.
  assign copy_full_d = dig_take || (copy_full_q && !(out_load && word_last));
  assign cmd_full_d = cmd_take || (cmd_full_q && !(out_load && word_last));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_full_q <= 1'b0;
      cmd_full_q <= 1'b0;
      cmd_q <= '0;
    end else begin
      copy_full_q <= copy_full_d;
      cmd_full_q  <= cmd_full_d;
      if (cmd_take) begin
        cmd_q <= cmd_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (dig_take) begin
      copy_q <= dig_words_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Output pointer: next byte of the copy, bytes left, words in the current burst
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    rd_byte_d = rd_byte_q;
    left_d = left_q;
    burst_cnt_d = burst_cnt_q;
    if (cmd_take) begin
      rd_byte_d = cmd_i.skip;
      left_d = cmd_i.nbytes;
      burst_cnt_d = '0;
    end else if (out_load) begin
      rd_byte_d = rd_byte_q + 8'd8;
      left_d = word_last ? 8'd0 : (left_q - 8'd8);
      burst_cnt_d = burst_cnt_q + BURST_W'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_byte_q <= '0;
      left_q <= '0;
      burst_cnt_q <= '0;
    end else begin
      rd_byte_q <= rd_byte_d;
      left_q <= left_d;
      burst_cnt_q <= burst_cnt_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Output word: eight bytes from the byte pointer, bytes past the count cleared. One copy word
  // is read per cycle (word w holds output bytes 8w..8w+7): the word at the byte pointer when
  // it is aligned; otherwise the word after it, beside lo_q, which holds the word at the
  // pointer (read in a first cycle of the command, then the previous cycle's word).
  // ---------------------------------------------------------------------------------------------
  assign word_idx = WIDX_W'(rd_byte_q[7:3]);
  assign word_nbytes = word_last ? left_q[3:0] : 4'd8;
  assign sel_idx = (aligned || prime) ? word_idx : (word_idx + WIDX_W'(1));

  // The byte-order conversion of the selected word, by the command's algorithm and lane: SHA-2
  // big-endian words (SHA-224/256: the lane's 32-bit words, two per output word), Keccak
  // little-endian lanes; words past the digest read 0.
  always_comb begin
    sel_raw  = '0;
    sel_pair = '0;
    for (int unsigned w = 0; w < BLK_WORDS; w++) begin
      if (sel_idx == WIDX_W'(w)) begin
        sel_raw = copy_q[w];
      end
    end
    for (int unsigned w = 0; w < 4; w++) begin
      if (sel_idx == WIDX_W'(w)) begin
        sel_pair = {
          copy_q[2*w+1][cmd_q.lane*HALF_W+:HALF_W], copy_q[2*w][cmd_q.lane*HALF_W+:HALF_W]
        };
      end
    end
    if (alg_is_keccak(cmd_q.alg)) begin
      sel_word = sel_raw;
    end else if (alg_is_sha256_family(cmd_q.alg)) begin
      sel_word = {bswap32(sel_pair[WORD_W-1:HALF_W]), bswap32(sel_pair[HALF_W-1:0])};
    end else begin
      sel_word = (sel_idx < WIDX_W'(SHA2_WORDS)) ? bswap64(sel_raw) : '0;
    end
  end

  // A command starts unprimed; an unaligned one reads its first word into lo_q, and every word
  // it emits leaves its upper word there for the next.
  always_comb begin
    primed_d = primed_q;
    if (cmd_take) begin
      primed_d = 1'b0;
    end else if (prime) begin
      primed_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      primed_q <= 1'b0;
    end else begin
      primed_q <= primed_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (prime || (out_load && !aligned)) begin
      lo_q <= sel_word;
    end
  end

  always_comb begin
    word_pair = aligned ? {WORD_W'(0), sel_word} : ({sel_word, lo_q} >> {rd_byte_q[2:0], 3'b000});
    for (int unsigned b = 0; b < WORD_BYTES; b++) begin
      word_data[8*b+:8] = (4'(b) < word_nbytes) ? word_pair[8*b+:8] : 8'h00;
    end
  end

  // Share 1 of a masked Keccak copy: the same select; the shares are joined only in out_d.data,
  // for the bytes that leave (each share is masked to the byte count first).
  if (MASKED_KECCAK) begin : gen_share1
    logic [BLK_WORDS-1:0][WORD_W-1:0] copy1_q;
    logic [WORD_W-1:0] word1_lo;
    logic [WORD_W-1:0] word1_hi;
    logic [2*WORD_W-1:0] word1_pair;

    always_ff @(posedge clk_i) begin
      if (dig_take) begin
        copy1_q <= dig_shr1_i;
      end
    end

    always_comb begin
      word1_lo = '0;
      word1_hi = '0;
      for (int unsigned w = 0; w < BLK_WORDS; w++) begin
        if (word_idx == WIDX_W'(w)) begin
          word1_lo = copy1_q[w];
        end
        if (word_idx + WIDX_W'(1) == WIDX_W'(w)) begin
          word1_hi = copy1_q[w];
        end
      end
      word1_pair = {word1_hi, word1_lo} >> {rd_byte_q[2:0], 3'b000};
      for (int unsigned b = 0; b < WORD_BYTES; b++) begin
        word_data1[8*b+:8] = ((4'(b) < word_nbytes) && alg_is_keccak(cmd_q.alg)) ?
            word1_pair[8*b+:8] : 8'h00;
      end
    end
  end else begin : gen_no_share1
    logic unused_share1;
    assign unused_share1 = ^dig_shr1_i;
    assign word_data1 = '0;
  end

  always_comb begin
    out_d = '0;
    out_d.kind = OUT_DATA;
    out_d.job_id = cmd_q.job_id;
    out_d.data = word_data ^ word_data1;
    out_d.nbytes = word_nbytes;
    out_d.burst_end = word_last || (burst_cnt_q == BURST_LAST);
    out_d.status = ST_OK;
    out_d.detail = '0;
  end

  assign out_valid_d = out_load || (out_valid_q && !out_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_last_q  <= 1'b0;
      out_fb_q    <= 1'b0;
      out_lane_q  <= '0;
    end else begin
      out_valid_q <= out_valid_d;
      if (out_load) begin
        out_last_q <= word_last;
        out_fb_q   <= cmd_q.fb;
        out_lane_q <= cmd_q.lane;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load) begin
      out_q <= out_d;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_o = out_q;
  assign out_fb_o = out_fb_q;
  assign out_lane_o = out_lane_q;
  assign done_o = out_valid_q && out_ready_i && out_last_q;

endmodule
