// hce_cov_rdma_chk: test-plan cover point of a bus error on a spill read (cover property, bound
// into hce_rdma; make coverage reads its count).
// Function : a stream releases its commands in the order it accepted them, each ending with a
//            beat with meta.last; the checker keeps each stream's spill flags of accepted,
//            unreleased commands in order (a bit queue of QDEPTH), so the flag of the command
//            being released is the queue's head. UC2_TREE_SPILL_BUS__READ: a released beat of
//            a spill read with a bus error (poison with bus_err: SLVERR or DECERR on its R).
// Latency  : sampled at the rising edge of clk_i (aclk); disabled in reset.
// Handshake: observes only.
/* verilator lint_off UNUSEDSIGNAL */
module hce_cov_rdma_chk
  import hce_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 8,
    parameter int unsigned QDEPTH      = 32
) (
    input logic clk_i,  // aclk
    input logic rst_ni,  // reset, active low
    input logic [NUM_STREAMS-1:0] cmd_take_i,  // a command accepted by stream s
    input logic cmd_spill_i,  // its spill flag
    input logic [NUM_STREAMS-1:0] out_take_i,  // a beat released by stream s
    input hce_rd_meta_t out_meta_i    // its side channel
    [NUM_STREAMS]
);

  localparam int unsigned CntW = $clog2(QDEPTH + 1);
  localparam int unsigned IdxW = $clog2(QDEPTH);

  logic [NUM_STREAMS-1:0][QDEPTH-1:0] flags_q;  // bit 0: the command being released
  logic [NUM_STREAMS-1:0][  CntW-1:0] cnt_q;
  logic [NUM_STREAMS-1:0]             hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_q <= '0;
      cnt_q   <= '0;
    end else begin
      for (int unsigned s = 0; s < NUM_STREAMS; s++) begin
        logic              pop;
        logic [QDEPTH-1:0] f;
        logic [  CntW-1:0] c;
        pop = out_take_i[s] && out_meta_i[s].last && (cnt_q[s] != '0);
        f   = pop ? (flags_q[s] >> 1) : flags_q[s];
        c   = pop ? cnt_q[s] - 1'b1 : cnt_q[s];
        if (cmd_take_i[s] && (32'(c) < QDEPTH)) begin
          f[IdxW'(c)] = cmd_spill_i;
          c    = c + 1'b1;
        end
        flags_q[s] <= f;
        cnt_q[s]   <= c;
      end
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < NUM_STREAMS; s++) begin
      hit[s] = out_take_i[s] && (cnt_q[s] != '0) && flags_q[s][0] && out_meta_i[s].poison &&
          out_meta_i[s].bus_err;
    end
  end

  UC2_TREE_SPILL_BUS__READ :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |hit);

endmodule
