// hce_fifo_chk: FIFO overflow / underflow checker (concurrent SVA, bound into a FIFO).
// Function : push_i and pop_i are the transfers into and out of the FIFO (valid && ready).
//            Always: no push while full_i, no pop while empty_i. With MODEL = 1 (push and pop
//            in one clock domain) an occupancy model also checks that the occupancy stays in
//            0..DEPTH and that full_i and empty_i are exact: full_i == (occupancy == DEPTH) and
//            empty_i == (occupancy == 0). MODEL = 0 for one side of an asynchronous FIFO.
// Latency  : properties sampled at the rising edge of clk_i; disabled in reset.
// Handshake: observes only.
module hce_fifo_chk #(
    parameter int unsigned DEPTH = 4,
    parameter bit MODEL = 1'b0
) (
    input logic clk_i,   // FIFO clock (of the side observed)
    input logic rst_ni,  // reset, active low
    input logic push_i,  // a word is written
    input logic pop_i,   // a word is read
    input logic full_i,  // FIFO reports full
    input logic empty_i  // FIFO reports empty
);

  localparam int unsigned OCC_W = $clog2(DEPTH + 2);

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !full_i)
  else $error("hce_fifo_chk: push while full");

  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> !empty_i)
  else $error("hce_fifo_chk: pop while empty");

  if (MODEL) begin : gen_model
    logic [OCC_W-1:0] occ_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        occ_q <= '0;
      end else begin
        occ_q <= occ_q + OCC_W'(push_i) - OCC_W'(pop_i);
      end
    end

    a_occ_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) occ_q <= OCC_W'(DEPTH))
    else $error("hce_fifo_chk: occupancy above DEPTH");

    a_pop_has_word :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> occ_q != '0)
    else $error("hce_fifo_chk: pop of a word that was never pushed");

    a_full_exact :
    assert property (@(posedge clk_i) disable iff (!rst_ni) full_i == (occ_q == OCC_W'(DEPTH)))
    else $error("hce_fifo_chk: full flag does not match the occupancy");

    a_empty_exact :
    assert property (@(posedge clk_i) disable iff (!rst_ni) empty_i == (occ_q == '0))
    else $error("hce_fifo_chk: empty flag does not match the occupancy");
  end

endmodule
