// hce_credit_cnt_formal: SymbiYosys wrapper of hce_credit_cnt (immediate assertions only).
// Function : take and give are free inputs within the cell's rules (take only with a credit
//            available, give only below MAX or with a take); reset in the first cycle and at
//            any later time. Properties (also in hce_credit_chk, bound in simulation): count
//            within 0..MAX, count equal to a model that starts at INIT and moves by
//            give - take, avail_o == (count != 0).
// Latency  : none (properties only).
// Handshake: none.
module hce_credit_cnt_formal #(
    parameter int unsigned MAX  = 5,
    parameter int unsigned INIT = 3
) (
    input logic clk_i,
    input logic rst_ni,
    input logic take_i,
    input logic give_i
);

  localparam int unsigned COUNT_W = $clog2(MAX + 1);

  logic               avail;
  logic [COUNT_W-1:0] count;
  logic               init_q = 1'b1;
  logic [COUNT_W-1:0] model_q;

  hce_credit_cnt #(
      .MAX (MAX),
      .INIT(INIT)
  ) u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .take_i (take_i),
      .give_i (give_i),
      .avail_o(avail),
      .count_o(count)
  );

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_q <= COUNT_W'(INIT);
    end else begin
      model_q <= model_q + COUNT_W'(give_i) - COUNT_W'(take_i);
    end
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
    if (take_i) begin
      assume (avail);
    end
    if (give_i && !take_i) begin
      assume (32'(count) < MAX);
    end
  end

  always_comb begin
    if (rst_ni && !init_q) begin
      assert (32'(count) <= MAX);
      assert (count == model_q);
      assert (avail == (count != '0));
    end
  end

endmodule
