// hce_cts_chain_chk: protocol checker of the chain sequencer of one lane (concurrent SVA).
// Function : a started job fits (CHAIN: a template of 1..168 bytes, which streams through,
//            and 1..255 steps; HMAC: a digest of at most 8 TMPL_WORDS bytes; a buffer of fewer
//            than 8 words takes SHA-224/256 jobs only: the decode's and the lane rules'
//            guarantee); a bb_patch pass comes only from a CHAIN job, after its pass 0, and
//            bb_fb only on a CHAIN pass before the last; the pass descriptor and the message
//            word are held stable until taken, except that a kill lowers both (nothing is
//            offered in the cycle after a kill); a message word has 1..8 bytes, 8 unless it
//            is the last, and zero bytes above its count; fb_ready_o is always high; the
//            patch port holds still while its enable is set, except in a bb_patch take's next
//            cycle, when only the counter windows change.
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
    input logic                  chain_i,       // ... a CHAIN job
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
    // Patch port
    input hce_bb_patch_t         patch_i        // block-buffer patch
);

  localparam int unsigned TMPL_BYTES = TMPL_WORDS * WORD_BYTES;

  a_job_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i |-> hmac_i ? (32'(digest_i) <= TMPL_BYTES) :
      ((tmpl_len_i != '0) && (32'(tmpl_len_i) <= BB_BYTES) &&
       (steps_i != '0)))
  else $error("hce_cts_chain_chk: job does not fit the template buffer");

  a_small_sha256 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i && (TMPL_WORDS < WORD_BYTES) |-> sha256_i)
  else $error("hce_cts_chain_chk: a job other than SHA-224/256 on a small template buffer");

  // The job's CHAIN flag, from its start.
  logic direct_q;
  logic first_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      direct_q <= 1'b0;
      first_q  <= 1'b0;
    end else if (start_i) begin
      direct_q <= chain_i;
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

  // The core applies the patch at the lane's CORE_INIT, which the controller issues between
  // two takes: everything but the counter windows is the job's, and they change only at a
  // take.
  a_patch_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) patch_i.en && $past(
      patch_i.en
  ) && !$past(
      pass_valid_i && pass_ready_i
  ) |-> $stable(
      patch_i
  ))
  else $error("hce_cts_chain_chk: patch port changed between two takes");

endmodule
