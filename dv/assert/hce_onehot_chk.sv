// hce_onehot_chk: one-hot select checker (concurrent SVA).
// Function : vec_i is one-hot while en_i is high and zero or one-hot while en_i is low.
// Latency  : properties sampled at the rising edge of clk_i; disabled in reset.
// Handshake: observes only.
module hce_onehot_chk #(
    parameter int unsigned N = 4
) (
    input logic         clk_i,   // clock
    input logic         rst_ni,  // reset, active low
    input logic         en_i,    // a selection must be made
    input logic [N-1:0] vec_i    // select vector
);

  a_onehot_en :
  assert property (@(posedge clk_i) disable iff (!rst_ni) en_i |-> $onehot(vec_i))
  else $error("hce_onehot_chk: select not one-hot while enabled");

  a_onehot0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !en_i |-> $onehot0(vec_i))
  else $error("hce_onehot_chk: more than one select bit set");

endmodule
