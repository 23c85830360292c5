// hce_hs_chk: valid/ready handshake checker (concurrent SVA, bound next to a channel).
// Function : once valid_i is high without ready_i, valid_i stays high and data_i stays stable
//            until the transfer (valid_i && ready_i). Checks the sender of the channel.
// Latency  : properties sampled at the rising edge of clk_i; disabled in reset.
// Handshake: observes only.
module hce_hs_chk #(
    parameter int unsigned WIDTH = 1
) (
    input logic             clk_i,    // channel clock
    input logic             rst_ni,   // channel reset, active low
    input logic             valid_i,  // channel valid
    input logic             ready_i,  // channel ready
    input logic [WIDTH-1:0] data_i    // channel payload
);

  // A stalled offer is held: valid stays high.
  a_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i && !ready_i |=> valid_i)
  else $error("hce_hs_chk: valid dropped before the transfer");

  // A stalled offer is held: the payload does not change.
  a_data_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i && !ready_i |=> $stable(data_i))
  else $error("hce_hs_chk: payload changed before the transfer");

endmodule
