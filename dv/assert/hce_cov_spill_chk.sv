// hce_cov_spill_chk: test-plan cover points of spill reads at one read-DMA stream's splitter
// (cover properties, bound into hce_rdma_split; make coverage reads their counts).
// Function : a spill read (node-stack fill) is a read-DMA command with its spill flag set,
//            issued under the data ID class like any other read and held at the head of its
//            stream's queue until spill_seq_ok(spill_done_i, its spill_seq). Points:
//            UC2_TREE_SPILL__READ, a spill read loaded into the splitter (its bursts go out);
//            DMA_SPILL_READ_ORDER, a spill read loaded after it was held at least one cycle for
//            its spill write's BRESP.
// Latency  : sampled at the rising edge of clk_i (aclk); disabled in reset.
// Handshake: observes only.
module hce_cov_spill_chk (
    input logic clk_i,       // aclk
    input logic rst_ni,      // reset, active low
    input logic load_i,      // the head command is loaded
    input logic head_vld_i,  // a head command is there
    input logic head_spl_i,  // the head command is a spill read
    input logic head_ok_i    // its spill write has its BRESP (or it is no spill read)
);

  logic held_q;  // in the previous cycle a spill read waited at the head

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
    end else begin
      held_q <= head_vld_i && head_spl_i && !head_ok_i;
    end
  end

  UC2_TREE_SPILL__READ :
  cover property (@(posedge clk_i) disable iff (!rst_ni) load_i && head_spl_i);

  DMA_SPILL_READ_ORDER :
  cover property (@(posedge clk_i) disable iff (!rst_ni) load_i && head_spl_i && held_q);

endmodule
