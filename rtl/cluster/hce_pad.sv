// hce_pad: padding and framing unit of one core cluster, one 64-bit datapath for both lanes.
// Function : per lane a job (hce_pad_job_t) is framed into whole blocks of the core's block
//            buffer: an optional prefix built on chip (SP 800-185 left_encode, encode_string,
//            bytepad; HMAC key blocks from the key port), the message words of the sequencer,
//            then Merkle-Damgard padding (0x80, zeros, 128-bit or 64-bit big-endian bit length)
//            or sponge padding (domain suffix, zeros, final 0x80). Stage 1 builds one 64-bit
//            pad word (message byte order) per cycle for one lane, chosen round-robin; stage 2
//            converts it to the block-buffer format and writes it in one cycle (SHA-224/256:
//            one pair write of the lane's two 32-bit schedule words). Each lane has its own
//            128-bit byte counter and byte packer; message words go through the packer, so a
//            session part continues a partial block at any byte offset, and a non-final part
//            stops after its last whole block, keeping the partial block (buffer words and
//            packer bytes). Restore writes load the count, packer and buffer words.
// Latency  : a word is written by stage 2 one cycle after stage 1 built it. A block of n pad
//            words is written in n cycles (lanes interleaved when both step).
// Handshake: valid/ready on the input words and the key port. pad_ctrl_blk_ready_o[l] rises
//            in the cycle of the last write of a lane's block (with pad_ctrl_blk_final_o for
//            the job's last block; the write lands at the end of that cycle) and stays until
//            ctrl_pad_taken_i[l]; the lane writes nothing more until then, nor while
//            ctrl_pad_hold_i[l] is high.
module hce_pad
  import hce_pkg::*;
  import hce_core_pkg::BB_PAIR_BASE;
  import hce_cluster_pkg::*;
(
    input  logic                       clk_i,                   // eclk
    input  logic                       rst_ni,                  // eclk reset, active low
    // Controller
    input  logic           [LANES-1:0] ctrl_pad_start_i,        // lane starts a job
    input  hce_pad_job_t               ctrl_pad_job_i,          // job of that lane
    input  logic           [LANES-1:0] ctrl_pad_flush_i,        // drop the lane's job
    input  logic           [LANES-1:0] ctrl_pad_taken_i,        // lane's block captured
    input  logic           [LANES-1:0] ctrl_pad_hold_i,         // lane's half still in use
    output logic           [LANES-1:0] pad_ctrl_blk_ready_o,    // lane's block complete
    output logic           [LANES-1:0] pad_ctrl_blk_final_o,    // it is the job's last
    // Sequencer word streams
    input  logic           [LANES-1:0] seq_pad_valid_i,         // word offered
    output logic           [LANES-1:0] seq_pad_ready_o,         // word taken
    input  hce_byte_word_t [LANES-1:0] seq_pad_word_i,          // word
    // Save/restore engine: restore writes, session state of each lane
    input  logic                       ctx_pad_rs_valid_i,      // restore write
    input  hce_pad_rs_t                ctx_pad_rs_i,            // lane, kind, data
    output logic           [LANES-1:0] pad_ctrl_idle_o,         // lane's words all written
    output hce_pad_sess_t  [LANES-1:0] pad_ctx_sess_o,          // count, partial block
    // Key-store prefix port (HMAC and KMAC key blocks)
    input  logic                       key_pad_valid_i,         // key word offered
    output logic                       key_pad_ready_o,         // key word taken
    input  hce_key_word_t              key_pad_word_i,          // key word, lane tag
    // Block-buffer writes to the core
    output logic                       pad_core_bb_wr_valid_o,  // write
    output hce_bb_wr_t                 pad_core_bb_wr_o         // index, halves, data
);

  typedef enum logic [3:0] {
    PH_IDLE     = 4'd0,
    PH_ENC_RATE = 4'd1,  // left_encode(rate)
    PH_ENC0     = 4'd2,  // left_encode(8 * len0)
    PH_STR0     = 4'd3,  // string 0 bytes
    PH_ENC1     = 4'd4,  // left_encode(8 * len1)
    PH_STR1     = 4'd5,  // string 1 bytes
    PH_FILL     = 4'd6,  // fill to the block boundary
    PH_MSG      = 4'd7,  // message words
    PH_FIN      = 4'd8   // padding words after the message
  } hce_pad_phase_e;

  typedef enum logic [1:0] {
    KIND_KECCAK = 2'd0,  // little-endian 64-bit lanes
    KIND_SHA512 = 2'd1,  // big-endian 64-bit W, 128-bit length
    KIND_SHA256 = 2'd2   // big-endian 32-bit W in one lane half, 64-bit length
  } hce_pad_kind_e;

  // left_encode of a byte count in bits, at most three value bytes (8 * 65535 < 2^24).
  typedef struct packed {
    logic [31:0] data;    // byte 0 (the length of the value) in bits 7:0
    logic [3:0]  nbytes;  // 2..4
  } hce_enc_t;

  localparam logic [4:0] SHA512_LEN_HI_IDX = 5'd14;  // first length word, SHA-512 family
  localparam logic [4:0] SHA256_LEN_IDX = 5'd7;  // the length word, SHA-224/256

  // ---------------------------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------------------------
  function automatic hce_enc_t left_encode_bits(logic [15:0] len);
    logic [18:0] x;
    hce_enc_t enc;
    x = {len, 3'b000};
    if (x[18:16] != '0) begin
      enc.data   = {x[7:0], x[15:8], 5'b00000, x[18:16], 8'd3};
      enc.nbytes = 4'd4;
    end else if (x[15:8] != '0) begin
      enc.data   = {8'd0, x[7:0], x[15:8], 8'd2};
      enc.nbytes = 4'd3;
    end else begin
      enc.data   = {16'd0, x[7:0], 8'd1};
      enc.nbytes = 4'd2;
    end
    return enc;
  endfunction

  function automatic logic [WORD_W-1:0] byte_mask(logic [3:0] nbytes);
    logic [WORD_W-1:0] mask;
    for (int b = 0; b < WORD_BYTES; b++) begin
      mask[8*b+:8] = (4'(b) < nbytes) ? 8'hFF : 8'h00;
    end
    return mask;
  endfunction

  // Byte moves written as AND-OR selects of a decoded shift amount: no barrel shifter that
  // synthesis could share between the lanes behind the lane select, no priority chain.
  function automatic logic [WORD_W-1:0] bytes_down(logic [WORD_W-1:0] w, logic [2:0] n);
    logic [WORD_W-1:0] r;
    r = '0;
    for (int k = 0; k < WORD_BYTES; k++) begin
      for (int j = 0; j < WORD_BYTES; j++) begin
        r[8*k+:8] = r[8*k+:8] | (w[8*j+:8] & {8{(j - k) == int'(n)}});
      end
    end
    return r;
  endfunction

  function automatic logic [119:0] bytes_up(logic [WORD_W-1:0] w, logic [2:0] n);
    logic [119:0] r;
    r = '0;
    for (int k = 0; k < 15; k++) begin
      for (int j = 0; j < WORD_BYTES; j++) begin
        r[8*k+:8] = r[8*k+:8] | (w[8*j+:8] & {8{(k - j) == int'(n)}});
      end
    end
    return r;
  endfunction

  function automatic logic [WORD_W-1:0] byte_at(logic [7:0] v, logic [2:0] n);
    logic [WORD_W-1:0] r;
    for (int k = 0; k < WORD_BYTES; k++) begin
      r[8*k+:8] = (3'(k) == n) ? v : 8'h00;
    end
    return r;
  endfunction

  function automatic logic [WORD_W-1:0] bswap64(logic [WORD_W-1:0] w);
    logic [WORD_W-1:0] r;
    for (int b = 0; b < WORD_BYTES; b++) begin
      r[8*b+:8] = w[8*(WORD_BYTES-1-b)+:8];
    end
    return r;
  endfunction

  function automatic logic [31:0] bswap32(logic [31:0] w);
    return {w[7:0], w[15:8], w[23:16], w[31:24]};
  endfunction

  function automatic hce_pad_kind_e kind_of(hce_alg_e alg);
    if (alg_is_keccak(alg)) begin
      return KIND_KECCAK;
    end
    return alg_is_sha256_family(alg) ? KIND_SHA256 : KIND_SHA512;
  endfunction

  // Keccak domain suffix with the first pad bit: SHA-3 0x06, SHAKE 0x1F, cSHAKE 0x04 (a cSHAKE
  // with empty N and S is SHAKE).
  function automatic logic [7:0] suffix_of(hce_alg_e alg, logic xof_plain);
    if ((alg == ALG_SHAKE128) || (alg == ALG_SHAKE256) || xof_plain) begin
      return 8'h1F;
    end
    return ((alg == ALG_CSHAKE128) || (alg == ALG_CSHAKE256)) ? 8'h04 : 8'h06;
  endfunction

  // Prefix steps in order; steps without bytes are skipped.
  function automatic hce_pad_phase_e pfx_after(hce_pad_phase_e ph, logic enc0, logic has0,
                                               logic enc1, logic has1);
    hce_pad_phase_e nxt;
    case (ph)
      PH_IDLE, PH_ENC_RATE: begin
        nxt = enc0 ? PH_ENC0 : has0 ? PH_STR0 : enc1 ? PH_ENC1 : has1 ? PH_STR1 : PH_FILL;
      end
      PH_ENC0: nxt = has0 ? PH_STR0 : enc1 ? PH_ENC1 : has1 ? PH_STR1 : PH_FILL;
      PH_STR0: nxt = enc1 ? PH_ENC1 : has1 ? PH_STR1 : PH_FILL;
      PH_ENC1: nxt = has1 ? PH_STR1 : PH_FILL;
      default: nxt = PH_FILL;
    endcase
    return nxt;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Per-lane state
  // ---------------------------------------------------------------------------------------------
  hce_pad_phase_e [LANES-1:0] phase_q;
  hce_pad_phase_e [LANES-1:0] phase_d;
  logic [LANES-1:0] blk_full_q;  // stage 1 built the block's last word; wait for the take
  logic [LANES-1:0] blk_full_d;
  logic [LANES-1:0] ready_q;  // the block's last word is written in this cycle or was before
  logic [LANES-1:0] final_q;
  logic [LANES-1:0] carry_q;  // byte counter carry into the upper 64 bits pending
  logic [LANES-1:0] carry_d;
  logic [LANES-1:0] started_q;  // FIN: the 0x80 / suffix byte is placed
  logic [LANES-1:0] started_d;
  logic [LANES-1:0] len_ok_q;  // FIN, SHA-2: the length fits in the current block
  logic [LANES-1:0] len_ok_d;

  // Datapath registers (enables only)
  hce_pad_job_t [LANES-1:0] job_q;
  hce_pad_kind_e [LANES-1:0] kind_q;
  logic [LANES-1:0][4:0] last_idx_q;  // index of the block's last pad word
  logic [LANES-1:0][7:0] suffix_q;  // Keccak domain suffix byte
  hce_enc_t [LANES-1:0] enc0_q;
  hce_enc_t [LANES-1:0] enc1_q;
  logic [LANES-1:0][4:0] widx_q;  // next pad word index in the block
  logic [LANES-1:0][4:0] widx_d;
  logic [LANES-1:0][55:0] hold_q;  // packer: bytes waiting for a full word
  logic [LANES-1:0][55:0] hold_d;
  logic [LANES-1:0][2:0] hold_n_q;
  logic [LANES-1:0][2:0] hold_n_d;
  logic [LANES-1:0][2:0] in_off_q;  // bytes of the current input word already used
  logic [LANES-1:0][2:0] in_off_d;
  logic [LANES-1:0][15:0] rem_q;  // bytes left of the current string
  logic [LANES-1:0][15:0] rem_d;
  logic [LANES-1:0][63:0] cnt_lo_q;  // message byte count, bits 63:0
  logic [LANES-1:0][63:0] cnt_lo_d;
  logic [LANES-1:0][63:0] cnt_hi_q;  // message byte count, bits 127:64
  logic [LANES-1:0] cnt_en;

  // Stage 1 step results per lane
  logic [LANES-1:0] can_go;
  logic [LANES-1:0] go;
  logic [LANES-1:0] emit;
  logic [LANES-1:0] emit_final;
  logic [LANES-1:0][WORD_W-1:0] emit_word;
  logic [LANES-1:0] seq_take;
  logic [LANES-1:0] key_take;
  logic sel_lane;
  logic rr_lane_q;
  // Restore writes
  logic rs_word;
  logic [LANES-1:0] rs_tail;
  logic [LANES-1:0] rs_cnt_lo;
  logic [LANES-1:0] rs_cnt_hi;

  // First prefix step of a job without left_encode(rate).
  hce_pad_phase_e pfx_first;
  assign pfx_first = pfx_after(
      PH_IDLE,
      ctrl_pad_job_i.pfx.enc0,
      (ctrl_pad_job_i.pfx.len0 != '0),
      ctrl_pad_job_i.pfx.enc1,
      (ctrl_pad_job_i.pfx.len1 != '0)
  );

  // Stage 2: takes a word every cycle (every format is written in one cycle)
  logic s2_valid_q;
  logic s2_lane_q;
  hce_pad_kind_e s2_kind_q;
  logic [4:0] s2_widx_q;
  logic [WORD_W-1:0] s2_word_q;
  logic s2_kill;

  // ---------------------------------------------------------------------------------------------
  // Stage 1, per lane: the step this lane takes if it is selected
  // ---------------------------------------------------------------------------------------------
  for (genvar l = 0; l < LANES; l++) begin : gen_lane
    hce_pfx_recipe_t pfx;
    hce_pad_phase_e pfx_next;
    logic is_str;
    logic str_key;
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
    logic [127:0] len_bits;
    logic [WORD_W-1:0] fin_m;
    logic [2:0] fin_b;
    logic fin_started;
    logic [WORD_W-1:0] fin_word;
    logic fin_final;
    logic [WORD_W-1:0] step_word;
    logic step_emit;
    logic step_final;
    logic [3:0] cnt_inc;
    logic [64:0] cnt_sum;
    logic blk_end;
    logic len_fits;

    assign pfx = job_q[l].pfx;
    assign pfx_next = pfx_after(phase_q[l], pfx.enc0, (pfx.len0 != '0), pfx.enc1, (pfx.len1 != '0));
    assign is_str = (phase_q[l] == PH_STR0) || (phase_q[l] == PH_STR1);
    assign str_key = is_str && (pfx.src == PFX_SRC_KEY);
    assign in_word = str_key ? key_pad_word_i.word : seq_pad_word_i[l];
    assign blk_end = (widx_q[l] == last_idx_q[l]);
    assign len_bits = {cnt_hi_q[l][60:0], cnt_lo_q[l], 3'b000};
    // After a 0x80 byte at the current index, the length still fits in this block, or the
    // block ends here and the next one holds it.
    assign len_fits = blk_end || (widx_q[l] < ((kind_q[l] == KIND_SHA512) ? SHA512_LEN_HI_IDX :
        SHA256_LEN_IDX));

    always_comb begin
      in_valid = 1'b1;
      if (str_key) begin
        in_valid = key_pad_valid_i && (key_pad_word_i.lane == LANE_ID_W'(l));
      end else if (is_str || (phase_q[l] == PH_MSG)) begin
        in_valid = seq_pad_valid_i[l];
      end
    end

    // A lane may step when it has work, its half of the buffer is free, its input is there,
    // and (FIN only) the byte count is final.
    assign can_go[l] = (phase_q[l] != PH_IDLE) && !blk_full_q[l] && !ctrl_pad_hold_i[l] &&
        !ctrl_pad_flush_i[l] && in_valid && !((phase_q[l] == PH_FIN) && carry_q[l]);

    // String bytes: the rest of the input word, at most the bytes left of the string.
    always_comb begin
      avail   = in_word.nbytes - {1'b0, in_off_q[l]};
      take    = (rem_q[l] < 16'(avail)) ? rem_q[l][3:0] : avail;
      shifted = bytes_down(in_word.data, in_off_q[l]);
    end

    // Prefix chunk into the packer.
    always_comb begin
      chunk      = '0;
      chunk_n    = '0;
      use_packer = 1'b1;
      case (phase_q[l])
        PH_ENC_RATE: begin
          chunk   = {48'd0, alg_block_bytes(job_q[l].alg), 8'd1};
          chunk_n = 4'd2;
        end
        PH_ENC0: begin
          chunk   = {32'd0, enc0_q[l].data};
          chunk_n = enc0_q[l].nbytes;
        end
        PH_ENC1: begin
          chunk   = {32'd0, enc1_q[l].data};
          chunk_n = enc1_q[l].nbytes;
        end
        PH_STR0, PH_STR1: begin
          chunk   = (shifted ^ {WORD_BYTES{pfx.xor_byte}}) & byte_mask(take);
          chunk_n = take;
        end
        PH_FILL: begin
          chunk_n = (hold_n_q[l] != '0) ? 4'd8 - {1'b0, hold_n_q[l]} :
              (widx_q[l] != '0) ? 4'd8 : 4'd0;
          chunk = {WORD_BYTES{pfx.fill_byte}} & byte_mask(chunk_n);
        end
        // Message words (bytes above nbytes are zero) behind the packer's held bytes.
        PH_MSG: begin
          chunk   = seq_pad_word_i[l].data;
          chunk_n = seq_pad_word_i[l].nbytes;
        end
        default: use_packer = 1'b0;
      endcase
    end

    assign merged      = {64'd0, hold_q[l]} | bytes_up(chunk, hold_n_q[l]);
    assign total       = {1'b0, hold_n_q[l]} + chunk_n;

    // Padding word at the current index: the message bytes held in the packer (fin_b of
    // them) followed by the pad bytes. SHA-2 writes the length in the block's last one or two
    // words when the 0x80 byte was placed before them in this block; else that block ends in
    // zeros.
    assign fin_m       = {8'd0, hold_q[l]};
    assign fin_b       = hold_n_q[l];
    assign fin_started = started_q[l];

    always_comb begin
      fin_word  = fin_m;
      fin_final = 1'b0;
      if (kind_q[l] == KIND_KECCAK) begin
        if (!fin_started) begin
          fin_word = fin_word | byte_at(suffix_q[l], fin_b);
        end
        if (blk_end) begin
          fin_word[WORD_W-1] = 1'b1;
          fin_final = 1'b1;
        end
      end else if (!fin_started) begin
        fin_word = fin_word | byte_at(8'h80, fin_b);
      end else if (len_ok_q[l] && (kind_q[l] == KIND_SHA512) && (widx_q[l] == SHA512_LEN_HI_IDX))
      begin
        fin_word = bswap64(len_bits[127:64]);
      end else if (len_ok_q[l] && blk_end) begin
        fin_word  = bswap64(len_bits[63:0]);
        fin_final = 1'b1;
      end
    end

    // The step: word built, bytes counted, inputs taken, next phase.
    always_comb begin
      step_word    = merged[WORD_W-1:0];
      step_emit    = use_packer && total[3];
      step_final   = 1'b0;
      cnt_inc      = step_emit ? 4'd8 : 4'd0;
      phase_d[l]   = phase_q[l];
      started_d[l] = started_q[l];
      len_ok_d[l]  = len_ok_q[l];
      in_off_d[l]  = in_off_q[l];
      rem_d[l]     = rem_q[l];
      seq_take[l]  = 1'b0;
      key_take[l]  = 1'b0;
      case (phase_q[l])
        PH_ENC_RATE, PH_ENC0, PH_ENC1: begin
          phase_d[l] = pfx_next;
        end
        PH_STR0, PH_STR1: begin
          rem_d[l] = rem_q[l] - 16'(take);
          if (take == avail) begin
            in_off_d[l] = '0;
            seq_take[l] = !str_key;
            key_take[l] = str_key;
          end else begin
            in_off_d[l] = in_off_q[l] + take[2:0];
          end
          if (rem_q[l] == 16'(take)) begin
            phase_d[l] = pfx_next;
          end
        end
        PH_FILL: begin
          if (chunk_n == '0) begin
            phase_d[l] = !job_q[l].src_empty ? PH_MSG : job_q[l].part ? PH_IDLE : PH_FIN;
          end
        end
        // The packer emits a word whenever it holds 8 bytes; after the last word a final
        // part pads from the held bytes, a non-final part stops and keeps them.
        PH_MSG: begin
          seq_take[l] = 1'b1;
          cnt_inc     = seq_pad_word_i[l].nbytes;
          if (seq_pad_word_i[l].last) begin
            phase_d[l]   = job_q[l].part ? PH_IDLE : PH_FIN;
            started_d[l] = 1'b0;
          end
        end
        PH_FIN: begin
          step_emit    = 1'b1;
          step_word    = fin_word;
          step_final   = fin_final;
          started_d[l] = 1'b1;
          phase_d[l]   = fin_final ? PH_IDLE : PH_FIN;
          if (!started_q[l]) begin
            len_ok_d[l] = len_fits;
          end else if (blk_end) begin
            len_ok_d[l] = 1'b1;
          end
        end
        default: ;
      endcase
      // The string counter is loaded on entry to a string step.
      if ((phase_d[l] == PH_STR0) && (phase_q[l] != PH_STR0)) begin
        rem_d[l] = pfx.len0;
      end else if ((phase_d[l] == PH_STR1) && (phase_q[l] != PH_STR1)) begin
        rem_d[l] = pfx.len1;
      end
    end

    assign emit[l]       = go[l] && step_emit;
    assign emit_word[l]  = step_word;
    assign emit_final[l] = step_final;

    // Packer and word index.
    always_comb begin
      hold_d[l]     = hold_q[l];
      hold_n_d[l]   = hold_n_q[l];
      widx_d[l]     = widx_q[l];
      blk_full_d[l] = blk_full_q[l];
      if (go[l] && use_packer) begin
        hold_d[l]   = total[3] ? merged[119:64] : merged[55:0];
        hold_n_d[l] = total[2:0];
      end
      // The first padding word takes the held message bytes.
      if (go[l] && (phase_q[l] == PH_FIN) && !started_q[l]) begin
        hold_d[l]   = '0;
        hold_n_d[l] = '0;
      end
      if (emit[l]) begin
        widx_d[l]     = blk_end ? '0 : widx_q[l] + 1'b1;
        blk_full_d[l] = blk_end;
      end
      if (ctrl_pad_taken_i[l] || ctrl_pad_flush_i[l]) begin
        blk_full_d[l] = 1'b0;
      end
    end

    assign cnt_sum     = {1'b0, cnt_lo_q[l]} + 65'(cnt_inc);
    assign cnt_en[l]   = go[l] && (cnt_inc != '0);
    assign cnt_lo_d[l] = cnt_sum[63:0];
    assign carry_d[l]  = cnt_en[l] ? cnt_sum[64] : 1'b0;

    // Control state
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        phase_q[l]    <= PH_IDLE;
        blk_full_q[l] <= 1'b0;
        ready_q[l]    <= 1'b0;
        final_q[l]    <= 1'b0;
        carry_q[l]    <= 1'b0;
        started_q[l]  <= 1'b0;
        len_ok_q[l]   <= 1'b0;
      end else begin
        blk_full_q[l] <= blk_full_d[l];
        carry_q[l]    <= carry_d[l];
        if (ctrl_pad_flush_i[l]) begin
          phase_q[l] <= PH_IDLE;
        end else if (ctrl_pad_start_i[l]) begin
          phase_q[l]   <= ctrl_pad_job_i.pfx.enable ?
              (ctrl_pad_job_i.pfx.enc_rate ? PH_ENC_RATE : pfx_first) :
              !ctrl_pad_job_i.src_empty ? PH_MSG : ctrl_pad_job_i.part ? PH_IDLE : PH_FIN;
          started_q[l] <= 1'b0;
          len_ok_q[l] <= 1'b1;
        end else if (go[l]) begin
          phase_q[l]   <= phase_d[l];
          started_q[l] <= started_d[l];
          len_ok_q[l]  <= len_ok_d[l];
        end
        // Ready from stage 1's last word of the block: it is offered in the cycle stage 2
        // writes that word. A CORE_BLOCK granted in that cycle enters the controller's
        // command register at its end, so the core captures the buffer a cycle later at the
        // earliest, when the write has landed. A flush in the write cycle drops the word and
        // clears ready; the lane's kill also drops whatever the core does with that block.
        if (ctrl_pad_taken_i[l] || ctrl_pad_flush_i[l]) begin
          ready_q[l] <= 1'b0;
        end else if (emit[l] && blk_end) begin
          ready_q[l] <= 1'b1;
          final_q[l] <= emit_final[l];
        end
      end
    end

    // Datapath registers
    always_ff @(posedge clk_i) begin
      if (ctrl_pad_start_i[l]) begin
        job_q[l] <= ctrl_pad_job_i;
        kind_q[l] <= kind_of(ctrl_pad_job_i.alg);
        last_idx_q[l] <= 5'(alg_block_bytes(ctrl_pad_job_i.alg) >> 3) - 5'd1;
        if (!ctrl_pad_job_i.resume) begin
          suffix_q[l] <= suffix_of(ctrl_pad_job_i.alg, ctrl_pad_job_i.xof_plain);
        end
        enc0_q[l] <= left_encode_bits(ctrl_pad_job_i.pfx.len0);
        enc1_q[l] <= left_encode_bits(ctrl_pad_job_i.pfx.len1);
        rem_q[l]      <= (ctrl_pad_job_i.pfx.len0 != '0) ? ctrl_pad_job_i.pfx.len0 :
            ctrl_pad_job_i.pfx.len1;
      end else if (go[l]) begin
        rem_q[l] <= rem_d[l];
      end
      // A resumed session part keeps the partial block and the count of its lane; a restore
      // loads them while the lane is held (the lane steps only after the restore).
      if ((ctrl_pad_start_i[l] && !ctrl_pad_job_i.resume) || ctrl_pad_flush_i[l]) begin
        widx_q[l]   <= '0;
        hold_q[l]   <= '0;
        hold_n_q[l] <= '0;
        in_off_q[l] <= '0;
      end else if (rs_tail[l]) begin
        widx_q[l]   <= ctx_pad_rs_i.widx;
        hold_q[l]   <= ctx_pad_rs_i.data[55:0];
        hold_n_q[l] <= ctx_pad_rs_i.nbytes;
        in_off_q[l] <= '0;
      end else if (go[l]) begin
        widx_q[l]   <= widx_d[l];
        hold_q[l]   <= hold_d[l];
        hold_n_q[l] <= hold_n_d[l];
        in_off_q[l] <= in_off_d[l];
      end
      if (rs_tail[l] && (kind_q[l] == KIND_KECCAK)) begin
        suffix_q[l] <= suffix_of(job_q[l].alg, ctx_pad_rs_i.plain);
      end
      if (ctrl_pad_start_i[l] && !ctrl_pad_job_i.resume) begin
        cnt_lo_q[l] <= '0;
        cnt_hi_q[l] <= '0;
      end else begin
        if (rs_cnt_lo[l]) begin
          cnt_lo_q[l] <= ctx_pad_rs_i.data;
        end else if (cnt_en[l]) begin
          cnt_lo_q[l] <= cnt_lo_d[l];
        end
        if (rs_cnt_hi[l]) begin
          cnt_hi_q[l] <= ctx_pad_rs_i.data;
        end else if (carry_q[l]) begin
          cnt_hi_q[l] <= cnt_hi_q[l] + 64'd1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Lane selection: round-robin when both lanes can step
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    sel_lane = 1'b0;
    if (can_go[1] && (!can_go[0] || rr_lane_q)) begin
      sel_lane = 1'b1;
    end
  end

  // A restore word takes stage 2 in its cycle: stage 1 waits.
  assign rs_word = ctx_pad_rs_valid_i && (ctx_pad_rs_i.kind == PAD_RS_WORD);

  for (genvar l = 0; l < LANES; l++) begin : gen_go
    assign go[l] = can_go[l] && (sel_lane == l) && !rs_word;
    assign rs_tail[l] = ctx_pad_rs_valid_i && (ctx_pad_rs_i.kind == PAD_RS_TAIL) &&
        (ctx_pad_rs_i.lane == LANE_ID_W'(l));
    assign rs_cnt_lo[l] = ctx_pad_rs_valid_i && (ctx_pad_rs_i.kind == PAD_RS_CNT_LO) &&
        (ctx_pad_rs_i.lane == LANE_ID_W'(l));
    assign rs_cnt_hi[l] = ctx_pad_rs_valid_i && (ctx_pad_rs_i.kind == PAD_RS_CNT_HI) &&
        (ctx_pad_rs_i.lane == LANE_ID_W'(l));
    // Idle: no step left, no block waiting for the core, no word of the lane in stage 2.
    assign pad_ctrl_idle_o[l] = (phase_q[l] == PH_IDLE) && !ready_q[l] &&
        !(s2_valid_q && (s2_lane_q == l));
    assign pad_ctx_sess_o[l].cnt = {cnt_hi_q[l], cnt_lo_q[l]};
    assign pad_ctx_sess_o[l].widx = widx_q[l];
    assign pad_ctx_sess_o[l].hold_n = hold_n_q[l];
    assign pad_ctx_sess_o[l].hold = hold_q[l];
  end

  assign seq_pad_ready_o = go & seq_take;
  assign key_pad_ready_o = |(go & key_take);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_lane_q <= 1'b0;
    end else if (go != '0) begin
      rr_lane_q <= !sel_lane;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 2: block-buffer format and write
  // ---------------------------------------------------------------------------------------------
  assign s2_kill = s2_valid_q && ctrl_pad_flush_i[s2_lane_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= (emit != '0) || rs_word;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rs_word) begin
      s2_lane_q <= ctx_pad_rs_i.lane;
      s2_kind_q <= kind_q[ctx_pad_rs_i.lane];
      s2_widx_q <= ctx_pad_rs_i.widx;
      s2_word_q <= ctx_pad_rs_i.data;
    end else if (emit != '0) begin
      s2_lane_q <= sel_lane;
      s2_kind_q <= kind_q[sel_lane];
      s2_widx_q <= widx_q[sel_lane];
      s2_word_q <= emit_word[sel_lane];
    end
  end

  always_comb begin
    pad_core_bb_wr_o = '0;
    case (s2_kind_q)
      // Pad word k holds W_2k (bytes 0..3) and W_2k+1 (bytes 4..7): one pair write.
      KIND_SHA256: begin
        pad_core_bb_wr_o.idx = BB_PAIR_BASE | {2'b00, s2_widx_q[2:0]};
        pad_core_bb_wr_o.half_mask = s2_lane_q ? 2'b10 : 2'b01;
        pad_core_bb_wr_o.data = {bswap32(s2_word_q[63:32]), bswap32(s2_word_q[31:0])};
      end
      KIND_SHA512: begin
        pad_core_bb_wr_o.idx       = s2_widx_q;
        pad_core_bb_wr_o.half_mask = 2'b11;
        pad_core_bb_wr_o.data      = bswap64(s2_word_q);
      end
      default: begin
        pad_core_bb_wr_o.idx       = s2_widx_q;
        pad_core_bb_wr_o.half_mask = 2'b11;
        pad_core_bb_wr_o.data      = s2_word_q;
      end
    endcase
  end

  assign pad_core_bb_wr_valid_o = s2_valid_q && !s2_kill;
  assign pad_ctrl_blk_ready_o   = ready_q;
  assign pad_ctrl_blk_final_o   = final_q;

endmodule
