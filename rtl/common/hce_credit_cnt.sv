// hce_credit_cnt: credit counter between 0 and MAX.
// Function : count_o starts at INIT after reset, take_i removes one credit, give_i returns
//            one; both in one cycle leave the count unchanged. avail_o is count_o != 0.
// Latency  : count_o and avail_o change at the clock edge after take_i / give_i (registered).
// Handshake: take_i only while avail_o is high; give_i only while count_o < MAX or together
//            with take_i (checked by hce_credit_chk, bound in the testbenches).
module hce_credit_cnt #(
    parameter int unsigned MAX = 4,
    parameter int unsigned INIT = MAX,
    localparam int unsigned COUNT_W = $clog2(MAX + 1)
) (
    input  logic               clk_i,    // clock
    input  logic               rst_ni,   // asynchronous reset, active low
    input  logic               take_i,   // one credit used
    input  logic               give_i,   // one credit returned
    output logic               avail_o,  // at least one credit
    output logic [COUNT_W-1:0] count_o   // credits available
);

  if (MAX < 1) begin : gen_err_max
    $error("hce_credit_cnt: MAX must be at least 1");
  end
  if (INIT > MAX) begin : gen_err_init
    $error("hce_credit_cnt: INIT must not exceed MAX");
  end

  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] count_d;
  logic               avail_q;
  logic               avail_d;

  always_comb begin
    count_d = count_q;
    if (take_i && !give_i) begin
      count_d = count_q - 1'b1;
    end else if (give_i && !take_i) begin
      count_d = count_q + 1'b1;
    end
    avail_d = (count_d != '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= COUNT_W'(INIT);
      avail_q <= (INIT != 0);
    end else begin
      count_q <= count_d;
      avail_q <= avail_d;
    end
  end

  assign avail_o = avail_q;
  assign count_o = count_q;

endmodule
