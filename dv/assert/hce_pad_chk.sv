// hce_pad_chk: checker of the padding unit's ports (concurrent SVA).
// Function : ready only with valid on the lane word streams and the key port; one lane start
//            per cycle (the job port is shared) and only on an idle lane; block final stable
//            while the block waits; ready held until taken or flushed; no buffer write of a lane
//            from a step made while the lane was held or after its block became ready
//            (restore words excepted, which come while the lane is held); writes to
//            words 0..20 with both halves or to a schedule-word pair with one half.
// Latency  : properties sampled at the rising edge of clk_i; disabled in reset.
// Handshake: observes only.
module hce_pad_chk
  import hce_pkg::*;
  import hce_cluster_pkg::*;
(
    input logic                    clk_i,                   // eclk
    input logic                    rst_ni,                  // eclk reset, active low
    input logic        [LANES-1:0] ctrl_pad_start_i,        // lane start
    input logic        [LANES-1:0] ctrl_pad_flush_i,        // lane flush
    input logic        [LANES-1:0] ctrl_pad_taken_i,        // block captured
    input logic        [LANES-1:0] ctrl_pad_hold_i,         // half in use
    input logic        [LANES-1:0] pad_ctrl_blk_ready_o,    // block complete
    input logic        [LANES-1:0] pad_ctrl_blk_final_o,    // job's last block
    input logic        [LANES-1:0] pad_ctrl_idle_o,         // lane idle
    input logic        [LANES-1:0] seq_pad_valid_i,         // word offered
    input logic        [LANES-1:0] seq_pad_ready_o,         // word taken
    input logic                    ctx_pad_rs_valid_i,      // restore write
    input hce_pad_rs_t             ctx_pad_rs_i,            // restore write
    input logic                    key_pad_valid_i,         // key word offered
    input logic                    key_pad_ready_o,         // key word taken
    input logic                    pad_core_bb_wr_valid_o,  // buffer write
    input hce_bb_wr_t              pad_core_bb_wr_o         // buffer write
);

  localparam int unsigned BB_WORDS = 21;

  logic [LANES-1:0] ready_held_q;  // block ready in the last cycle and not released there
  logic             rs_word_q;  // the last cycle presented a restore word
  logic [LANES-1:0] hold_q;  // the lanes held in the last cycle

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_held_q <= '0;
      rs_word_q    <= 1'b0;
      hold_q       <= '0;
    end else begin
      ready_held_q <= pad_ctrl_blk_ready_o & ~ctrl_pad_taken_i & ~ctrl_pad_flush_i;
      rs_word_q    <= ctx_pad_rs_valid_i && (ctx_pad_rs_i.kind == PAD_RS_WORD);
      hold_q       <= ctrl_pad_hold_i;
    end
  end

  a_start_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(ctrl_pad_start_i))
  else $error("hce_pad_chk: two lanes started in one cycle");

  a_key_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) key_pad_ready_o |-> key_pad_valid_i)
  else $error("hce_pad_chk: key word taken without a valid");

  a_wr_format :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pad_core_bb_wr_valid_o |-> (pad_core_bb_wr_o.idx[4:3] == 2'b11) ?
      (pad_core_bb_wr_o.half_mask inside {2'b01, 2'b10}) :
      ((pad_core_bb_wr_o.idx < 5'(BB_WORDS)) && (pad_core_bb_wr_o.half_mask == 2'b11)))
  else $error("hce_pad_chk: block-buffer write outside the buffer formats");

  for (genvar l = 0; l < LANES; l++) begin : gen_lane
    a_seq_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        seq_pad_ready_o[l] |-> seq_pad_valid_i[l])
    else $error("hce_pad_chk: lane %0d word taken without a valid", l);

    a_start_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ctrl_pad_start_i[l] |-> pad_ctrl_idle_o[l])
    else $error("hce_pad_chk: lane %0d started while not idle", l);

    // Final is read with ready: it does not change while the block waits.
    a_final_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ready_held_q[l] |-> $stable(
        pad_ctrl_blk_final_o[l]
    ))
    else $error("hce_pad_chk: lane %0d final changed while its block waited", l);

    a_ready_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ready_held_q[l] |-> pad_ctrl_blk_ready_o[l])
    else $error("hce_pad_chk: lane %0d block ready dropped before the take", l);

    // The write in this cycle was built by stage 1 in the last one (or is a restore word); a
    // write with both halves is lane 0's (a 64-bit or Keccak job).
    logic owner;
    assign owner = pad_core_bb_wr_valid_o &&
        ((l == 0) ? pad_core_bb_wr_o.half_mask[0] : (pad_core_bb_wr_o.half_mask == 2'b10));

    a_no_write_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        owner && !rs_word_q |-> !hold_q[l] && !ready_held_q[l])
    else $error("hce_pad_chk: lane %0d written while held or with its block ready", l);
  end

endmodule
