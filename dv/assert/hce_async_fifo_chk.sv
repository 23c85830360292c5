// hce_async_fifo_chk: pointer and flag checker of the asynchronous FIFO (concurrent SVA, bound
// into hce_async_fifo), the properties proved by dv/formal/hce_async_fifo_formal.
// Function : in each domain, the Gray pointer equals the Gray code of the binary pointer and
//            changes in at most one bit per clock edge (so the synchronizer never samples a
//            pointer between two values); the occupancy (write pointer less read pointer,
//            sampled in either domain) stays within 0..DEPTH; not full only below DEPTH
//            words; valid only with a word present.
// Latency  : properties sampled at the rising edge of the domain's clock; disabled while either
//            reset is asserted.
// Handshake: observes only.
module hce_async_fifo_chk #(
    parameter  int unsigned DEPTH = 8,
    localparam int unsigned PTR_W = $clog2(DEPTH) + 1
) (
    input logic             wr_clk_i,    // write clock
    input logic             wr_rst_ni,   // write reset, active low
    input logic             rd_clk_i,    // read clock
    input logic             rd_rst_ni,   // read reset, active low
    input logic [PTR_W-1:0] wr_bin_i,    // write pointer, binary
    input logic [PTR_W-1:0] wr_gray_i,   // write pointer, Gray (to the read domain)
    input logic [PTR_W-1:0] rd_bin_i,    // read pointer, binary
    input logic [PTR_W-1:0] rd_gray_i,   // read pointer, Gray (to the write domain)
    input logic             wr_ready_i,  // not full
    input logic             rd_valid_i   // not empty
);

  logic [PTR_W-1:0] occ;
  assign occ = wr_bin_i - rd_bin_i;

  a_wr_gray_code :
  assert property (@(posedge wr_clk_i) disable iff (!wr_rst_ni || !rd_rst_ni)
                   wr_gray_i == (wr_bin_i ^ (wr_bin_i >> 1)))
  else $error("hce_async_fifo_chk: write Gray pointer is not the code of the binary pointer");

  a_rd_gray_code :
  assert property (@(posedge rd_clk_i) disable iff (!wr_rst_ni || !rd_rst_ni)
                   rd_gray_i == (rd_bin_i ^ (rd_bin_i >> 1)))
  else $error("hce_async_fifo_chk: read Gray pointer is not the code of the binary pointer");

  a_wr_gray_one_bit :
  assert property (@(posedge wr_clk_i) disable iff (!wr_rst_ni || !rd_rst_ni) $countones(
      wr_gray_i ^ $past(wr_gray_i)
  ) <= 1)
  else $error("hce_async_fifo_chk: write Gray pointer changed in more than one bit");

  a_rd_gray_one_bit :
  assert property (@(posedge rd_clk_i) disable iff (!wr_rst_ni || !rd_rst_ni) $countones(
      rd_gray_i ^ $past(rd_gray_i)
  ) <= 1)
  else $error("hce_async_fifo_chk: read Gray pointer changed in more than one bit");

  a_occ_wr :
  assert property (@(posedge wr_clk_i) disable iff (!wr_rst_ni || !rd_rst_ni) 32'(occ) <= DEPTH)
  else $error("hce_async_fifo_chk: occupancy above DEPTH");

  a_occ_rd :
  assert property (@(posedge rd_clk_i) disable iff (!wr_rst_ni || !rd_rst_ni) 32'(occ) <= DEPTH)
  else $error("hce_async_fifo_chk: occupancy above DEPTH");

  a_ready_has_room :
  assert property (@(posedge wr_clk_i) disable iff (!wr_rst_ni || !rd_rst_ni)
                   wr_ready_i |-> 32'(occ) < DEPTH)
  else $error("hce_async_fifo_chk: not full with DEPTH words stored");

  a_valid_has_word :
  assert property (@(posedge rd_clk_i) disable iff (!wr_rst_ni || !rd_rst_ni)
                   rd_valid_i |-> occ != '0)
  else $error("hce_async_fifo_chk: valid with no word stored");

endmodule
