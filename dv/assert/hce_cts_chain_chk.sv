// hce_cts_chain_chk: protocol checker of the chain sequencer of one lane (concurrent SVA).
// Function : a started job fits the template buffer (CHAIN: 1..8 TMPL_WORDS template bytes
//            and 1..255 steps, a SHA-224/256 template, which streams through, at most 64
//            bytes; HMAC: a digest of at most 8 TMPL_WORDS bytes; a buffer of fewer than 8
//            words takes SHA-224/256 jobs only: the decode's and the lane rules' guarantee);
//            a bb_patch pass comes only from a SHA-224/256 CHAIN job, after its pass 0; the pass descriptor and the message word are held
//            stable until taken, except that a kill lowers both (nothing is offered in the
//            cycle after a kill); a message word has 1..8 bytes, 8 unless it is the last, and
//            zero bytes above its count;
//            fb_ready_o is always high; the template buffer takes a template word or a
//            feedback write, never both in one cycle; no message word at or past the first
//            feedback word is loaded in a cycle that writes feedback other than the last
//            feedback word (whose bytes the loaded word bypasses from the write data).
// Latency  : properties sampled at the rising edge of clk_i; disabled in reset.
// Handshake: observes only.
module hce_cts_chain_chk
  import hce_pkg::*;
  import hce_cluster_pkg::*;
#(
    parameter int unsigned TMPL_WORDS = BLK_WORDS  // template buffer words of the lane
) (
    input logic                  clk_i,         // eclk
    input logic                  rst_ni,        // eclk reset, active low
    input logic                  start_i,       // job accepted
    input logic                  hmac_i,        // ... an HMAC outer message
    input logic                  sha256_i,      // ... SHA-224/256
    input logic                  direct_i,      // ... SHA-224/256 CHAIN (direct feedback)
    input logic           [15:0] tmpl_len_i,    // ... template bytes (CHAIN)
    input logic           [ 7:0] steps_i,       // ... steps (CHAIN)
    input logic           [ 7:0] digest_i,      // ... digest bytes (HMAC)
    input logic                  kill_i,        // lane's job ended
    // Pass descriptors
    input logic                  pass_valid_i,  // pass offered
    input logic                  pass_ready_i,  // pass taken
    input hce_cts_pass_t         pass_i,        // pass
    // Message words
    input logic                  pad_valid_i,   // word offered
    input logic                  pad_ready_i,   // word taken
    input hce_byte_word_t        pad_word_i,    // word
    // Feedback
    input logic                  fb_ready_i,    // feedback taken
    // Internal selects
    input logic                  ld_take_i,     // template word written into the buffer
    input logic                  fb_wr_i,       // feedback write into the buffer
    input logic                  out_load_i,    // message word loaded from the buffer
    input logic                  out_fbw_i,     // ... at or past the first feedback word
    input logic                  fb_end_i       // last feedback word of the pass taken
);

  localparam int unsigned TMPL_BYTES = TMPL_WORDS * WORD_BYTES;

  a_job_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i |-> hmac_i ? (32'(digest_i) <= TMPL_BYTES) :
      ((tmpl_len_i != '0) && (32'(tmpl_len_i) <= (direct_i ? 64 : TMPL_BYTES)) &&
       (steps_i != '0)))
  else $error("hce_cts_chain_chk: job does not fit the template buffer");

  a_small_sha256 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i && (TMPL_WORDS < WORD_BYTES) |-> sha256_i)
  else $error("hce_cts_chain_chk: a job other than SHA-224/256 on a small template buffer");

  // The job's SHA-224/256 CHAIN flag, from its start.
  logic direct_q;
  logic first_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      direct_q <= 1'b0;
      first_q  <= 1'b0;
    end else if (start_i) begin
      direct_q <= direct_i;
      first_q  <= 1'b1;
    end else if (pass_valid_i && pass_ready_i) begin
      first_q <= 1'b0;
    end
  end

  a_bb_patch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pass_valid_i |-> (pass_i.bb_patch == (direct_q && !first_q)) &&
      (!pass_i.bb_fb || (direct_q && !pass_i.last)))
  else $error("hce_cts_chain_chk: bb_patch / bb_fb on a pass that is not a direct chain step");

  a_pass_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pass_valid_i && !pass_ready_i && !kill_i |=> pass_valid_i && $stable(
      pass_i
  ))
  else $error("hce_cts_chain_chk: pass descriptor dropped or changed before it was taken");

  a_pad_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pad_valid_i && !pad_ready_i && !kill_i |=> pad_valid_i && $stable(
      pad_word_i
  ))
  else $error("hce_cts_chain_chk: message word dropped or changed before it was taken");

  a_kill_drops :
  assert property (@(posedge clk_i) disable iff (!rst_ni) kill_i |=> !pass_valid_i && !pad_valid_i)
  else $error("hce_cts_chain_chk: a pass or message word offered after a kill");

  a_pad_nbytes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pad_valid_i |-> (pad_word_i.nbytes >= 4'd1) && (pad_word_i.nbytes <= 4'd8) &&
      (pad_word_i.last || (pad_word_i.nbytes == 4'd8)))
  else $error("hce_cts_chain_chk: message word byte count out of range");

  a_pad_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pad_valid_i && (pad_word_i.nbytes < 4'd8) |->
      ((pad_word_i.data >> {pad_word_i.nbytes[2:0], 3'b000}) == '0))
  else $error("hce_cts_chain_chk: message bytes above the byte count not zero");

  a_pass_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_valid_i |-> pass_i.msg_len != '0)
  else $error("hce_cts_chain_chk: pass with an empty message");

  a_fb_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fb_ready_i)
  else $error("hce_cts_chain_chk: feedback not taken");

  hce_onehot_chk #(
      .N(2)
  ) u_buf_src_chk (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b0),
      .vec_i ({ld_take_i, fb_wr_i})
  );

  hce_onehot_chk #(
      .N(2)
  ) u_buf_rd_chk (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b0),
      .vec_i ({out_load_i && out_fbw_i && !fb_end_i, fb_wr_i})
  );

endmodule
