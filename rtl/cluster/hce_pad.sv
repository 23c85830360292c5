// hce_pad: padding and framing unit of one core cluster, one 64-bit datapath for both lanes.
// Function : per lane a job (hce_pad_job_t) is framed into whole blocks of the core's block
//            buffer: a prefix built on chip (cSHAKE bytepad(encode_string(N) ||
//            encode_string(S)); HMAC (K || 0..) xor ipad / opad; KMAC the N = "KMAC" and key
//            bytepad groups), the message words, KMAC's right_encode(L), then Merkle-Damgard
//            padding (0x80, zeros, 128-bit or 64-bit big-endian bit length) or sponge padding
//            (domain suffix, zeros, final 0x80). Stage 1 (hce_pad_lane per lane) builds one
//            pad word (message byte order) per cycle for one lane, chosen round-robin; stage 2
//            (hce_pad_wr) writes it in the core's buffer format. Each lane has its own 128-bit
//            byte counter with a base for rebase starts and its own packer, so a session part
//            continues a partial block at any byte offset and a non-final part stops after its
//            last whole block. Restore writes load the count, packer and buffer words.
// Latency  : a word is written by stage 2 one cycle after stage 1 built it. A block of n pad
//            words is written in n cycles (lanes interleaved when both step).
// Handshake: valid/ready on the input words and the key port. pad_ctrl_blk_ready_o[l] rises
//            in the cycle of the last write of a lane's block (with pad_ctrl_blk_final_o for
//            the job's last block; the write lands at the end of that cycle) and stays until
//            ctrl_pad_taken_i[l]; the lane writes nothing more until then, nor while
//            ctrl_pad_hold_i[l] is high. A restore word takes stage 2: stage 1 waits.
//            MASKED_KECCAK: key words come with their share 1, which a second packer per lane
//            places beside share 0 and stage 2 writes as the block buffer's share 1.
module hce_pad
  import hce_pkg::*;
  import hce_cluster_pkg::*;
  import hce_pad_pkg::*;
#(
    parameter bit MASKED_KECCAK = 0  // key share-1 writes (units/masking)
) (
    input  logic                        clk_i,                   // eclk
    input  logic                        rst_ni,                  // eclk reset, active low
    // Controller
    input  logic           [ LANES-1:0] ctrl_pad_start_i,        // lane starts a job
    input  hce_pad_job_t                ctrl_pad_job_i,          // job of that lane
    input  logic           [ LANES-1:0] ctrl_pad_flush_i,        // drop the lane's job
    input  logic           [ LANES-1:0] ctrl_pad_taken_i,        // lane's block captured
    input  logic           [ LANES-1:0] ctrl_pad_hold_i,         // lane's half still in use
    output logic           [ LANES-1:0] pad_ctrl_blk_ready_o,    // lane's block complete
    output logic           [ LANES-1:0] pad_ctrl_blk_final_o,    // it is the job's last
    // Sequencer word streams
    input  logic           [ LANES-1:0] seq_pad_valid_i,         // word offered
    output logic           [ LANES-1:0] seq_pad_ready_o,         // word taken
    input  hce_byte_word_t [ LANES-1:0] seq_pad_word_i,          // word
    // Save/restore engine: restore writes, session state of each lane
    input  logic                        ctx_pad_rs_valid_i,      // restore write
    input  hce_pad_rs_t                 ctx_pad_rs_i,            // lane, kind, data
    output logic           [ LANES-1:0] pad_ctrl_idle_o,         // lane's words all written
    output hce_pad_sess_t  [ LANES-1:0] pad_ctx_sess_o,          // count, partial block
    // Key-store prefix port (HMAC and KMAC key blocks)
    input  logic                        key_pad_valid_i,         // key word offered
    output logic                        key_pad_ready_o,         // key word taken
    output logic           [ LANES-1:0] pad_key_due_o,           // KMAC key group next
    input  hce_key_word_t               key_pad_word_i,          // key word, lane tag
    input  logic           [WORD_W-1:0] key_pad_data1_i,         // its key share 1
    // Block-buffer writes to the core
    output logic                        pad_core_bb_wr_valid_o,  // write
    output hce_bb_wr_t                  pad_core_bb_wr_o,        // index, halves, data
    output logic           [WORD_W-1:0] pad_core_bb_wr_data1_o   // share 1 of the data
);

  logic          [    LANES-1:0]             can_go;
  logic          [    LANES-1:0]             go;
  logic          [    LANES-1:0]             emit;
  logic          [    LANES-1:0][WORD_W-1:0] emit_word;
  logic          [    LANES-1:0][WORD_W-1:0] emit_word1;
  logic          [    LANES-1:0][       4:0] lane_widx;
  hce_pad_kind_e [    LANES-1:0]             lane_kind;
  logic          [    LANES-1:0]             lane_busy;
  logic          [    LANES-1:0]             seq_take;
  logic          [    LANES-1:0]             key_take;
  logic                                      sel_lane;
  logic                                      rr_lane_q;
  // Restore writes
  logic                                      rs_word;
  logic          [    LANES-1:0]             rs_tail;
  logic          [    LANES-1:0]             rs_cnt_lo;
  logic          [    LANES-1:0]             rs_cnt_hi;
  // Stage 2 input and state
  logic                                      s2_in_valid;
  logic          [LANE_ID_W-1:0]             s2_in_lane;
  hce_pad_kind_e                             s2_in_kind;
  logic          [          4:0]             s2_in_widx;
  logic          [   WORD_W-1:0]             s2_in_word;
  logic          [   WORD_W-1:0]             s2_in_word1;
  logic                                      s2_busy;
  logic          [LANE_ID_W-1:0]             s2_lane;

  // ---------------------------------------------------------------------------------------------
  // Stage 1: one lane each
  // ---------------------------------------------------------------------------------------------
  for (genvar l = 0; l < LANES; l++) begin : gen_lane
    hce_pad_lane #(
        .LANE         (l),
        .MASKED_KECCAK(MASKED_KECCAK)
    ) u_lane (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .start_i     (ctrl_pad_start_i[l]),
        .job_i       (ctrl_pad_job_i),
        .flush_i     (ctrl_pad_flush_i[l]),
        .taken_i     (ctrl_pad_taken_i[l]),
        .hold_i      (ctrl_pad_hold_i[l]),
        .blk_ready_o (pad_ctrl_blk_ready_o[l]),
        .blk_final_o (pad_ctrl_blk_final_o[l]),
        .busy_o      (lane_busy[l]),
        .can_go_o    (can_go[l]),
        .go_i        (go[l]),
        .seq_valid_i (seq_pad_valid_i[l]),
        .seq_word_i  (seq_pad_word_i[l]),
        .seq_take_o  (seq_take[l]),
        .key_valid_i (key_pad_valid_i),
        .key_word_i  (key_pad_word_i),
        .key_data1_i (key_pad_data1_i),
        .key_take_o  (key_take[l]),
        .key_due_o   (pad_key_due_o[l]),
        .rs_tail_i   (rs_tail[l]),
        .rs_cnt_lo_i (rs_cnt_lo[l]),
        .rs_cnt_hi_i (rs_cnt_hi[l]),
        .rs_i        (ctx_pad_rs_i),
        .emit_o      (emit[l]),
        .emit_word_o (emit_word[l]),
        .emit_word1_o(emit_word1[l]),
        .widx_o      (lane_widx[l]),
        .kind_o      (lane_kind[l]),
        .sess_o      (pad_ctx_sess_o[l])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // Lane selection: round-robin when both lanes can step; a restore word takes stage 2 in its
  // cycle, so stage 1 waits.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    sel_lane = 1'b0;
    if (can_go[1] && (!can_go[0] || rr_lane_q)) begin
      sel_lane = 1'b1;
    end
  end

  assign rs_word = ctx_pad_rs_valid_i && (ctx_pad_rs_i.kind == PAD_RS_WORD);

  for (genvar l = 0; l < LANES; l++) begin : gen_go
    logic rs_mine;
    assign rs_mine = ctx_pad_rs_valid_i && (ctx_pad_rs_i.lane == LANE_ID_W'(l));
    assign go[l] = can_go[l] && (sel_lane == l) && !rs_word;
    assign rs_tail[l] = rs_mine && (ctx_pad_rs_i.kind == PAD_RS_TAIL);
    assign rs_cnt_lo[l] = rs_mine && (ctx_pad_rs_i.kind == PAD_RS_CNT_LO);
    assign rs_cnt_hi[l] = rs_mine && (ctx_pad_rs_i.kind == PAD_RS_CNT_HI);
    // Idle: no step left, no block waiting for the core, no word of the lane in stage 2.
    assign pad_ctrl_idle_o[l] = !lane_busy[l] && !pad_ctrl_blk_ready_o[l] &&
        !(s2_busy && (s2_lane == LANE_ID_W'(l)));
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
  // Stage 2: the selected lane's word or a restore word
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    s2_in_valid = (emit != '0) || rs_word;
    s2_in_lane  = sel_lane;
    s2_in_kind  = lane_kind[sel_lane];
    s2_in_widx  = lane_widx[sel_lane];
    s2_in_word  = emit_word[sel_lane];
    s2_in_word1 = emit_word1[sel_lane];
    if (rs_word) begin
      s2_in_lane  = ctx_pad_rs_i.lane;
      s2_in_kind  = lane_kind[ctx_pad_rs_i.lane];
      s2_in_widx  = ctx_pad_rs_i.widx;
      s2_in_word  = ctx_pad_rs_i.data;
      s2_in_word1 = '0;
    end
  end

  hce_pad_wr #(
      .SHARE1(MASKED_KECCAK)
  ) u_wr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (s2_in_valid),
      .lane_i       (s2_in_lane),
      .kind_i       (s2_in_kind),
      .widx_i       (s2_in_widx),
      .word_i       (s2_in_word),
      .word1_i      (s2_in_word1),
      .flush_i      (ctrl_pad_flush_i),
      .busy_o       (s2_busy),
      .lane_o       (s2_lane),
      .bb_wr_valid_o(pad_core_bb_wr_valid_o),
      .bb_wr_o      (pad_core_bb_wr_o),
      .bb_wr_data1_o(pad_core_bb_wr_data1_o)
  );

endmodule
