// hce_inline_route_chk: checker of the inline job path's routing (hce_inline_route).
// Function : a read command goes to one destination at most; per stream, a read-data beat
//            arrives only from the source of the stream's commands in flight (the mux select),
//            and a command end never passes with no command in flight; an inline job-id return
//            never meets a held one.
// Latency  : properties sampled at the rising edge of clk_i; disabled in reset.
// Handshake: observes only.
module hce_inline_route_chk #(
    parameter int unsigned NS = 8,
    parameter int unsigned CNT_W = 4
) (
    input logic                     clk_i,         // aclk
    input logic                     rst_ni,        // aclk reset, active low
    input logic                     dcmd_valid_i,  // command to the read DMA
    input logic                     icmd_valid_i,  // command to the hash reader
    input logic [NS-1:0][CNT_W-1:0] cnt_i,         // commands in flight per stream
    input logic [NS-1:0]            src_i,         // their source (1: hash reader)
    input logic [NS-1:0]            d_valid_i,     // read DMA beats
    input logic [NS-1:0]            i_valid_i,     // hash reader beats
    input logic [NS-1:0]            pop_i,         // a command's last beat passes
    input logic                     inl_free_i,    // inline job-id return
    input logic                     hold_i         // a return is held
);

  a_cmd_one_dest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(dcmd_valid_i && icmd_valid_i))
  else $error("hce_inline_route_chk: a command offered to both destinations");

  a_free_not_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(inl_free_i && hold_i))
  else $error("hce_inline_route_chk: an inline job-id return while one is held");

  for (genvar s = 0; s < NS; s++) begin : gen_stream
    a_dma_beat_in_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     d_valid_i[s] |-> (cnt_i[s] != '0) && !src_i[s])
    else $error("hce_inline_route_chk: read DMA beat on stream %0d outside its commands", s);

    a_inl_beat_in_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     i_valid_i[s] |-> (cnt_i[s] != '0) && src_i[s])
    else $error("hce_inline_route_chk: hash reader beat on stream %0d outside its commands", s);

    a_pop_in_flight :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i[s] |-> cnt_i[s] != '0)
    else $error("hce_inline_route_chk: command end on stream %0d with none in flight", s);

    c_switch_to_inline :
    cover property (@(posedge clk_i) disable iff (!rst_ni) i_valid_i[s] && $past(cnt_i[s] == '0));
  end

endmodule
