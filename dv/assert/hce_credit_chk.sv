// hce_credit_chk: credit counter checker (concurrent SVA).
// Function : count_i stays in 0..MAX; a credit is taken only while count_i > 0; a credit is
//            returned only while count_i < MAX (or together with a take); count_i moves by
//            give_i - take_i each cycle.
// Latency  : properties sampled at the rising edge of clk_i; disabled in reset.
// Handshake: observes only.
module hce_credit_chk #(
    parameter int unsigned MAX = 4,
    localparam int unsigned COUNT_W = $clog2(MAX + 1)
) (
    input logic               clk_i,   // clock
    input logic               rst_ni,  // reset, active low
    input logic               take_i,  // one credit used
    input logic               give_i,  // one credit returned
    input logic [COUNT_W-1:0] count_i  // credits available
);

  logic [COUNT_W-1:0] count_exp;

  always_comb begin
    count_exp = count_i;
    if (take_i && !give_i) begin
      count_exp = count_i - 1'b1;
    end else if (give_i && !take_i) begin
      count_exp = count_i + 1'b1;
    end
  end

  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_i <= COUNT_W'(MAX))
  else $error("hce_credit_chk: count above MAX");

  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> count_i != '0)
  else $error("hce_credit_chk: credit taken with none available");

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   give_i && !take_i |-> count_i != COUNT_W'(MAX))
  else $error("hce_credit_chk: credit returned with all credits available");

  a_count_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> count_i == $past(count_exp))
  else $error("hce_credit_chk: count did not move by give - take");

endmodule
