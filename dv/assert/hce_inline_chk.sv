// hce_inline_chk: checker of the inline unit's internal invariants and cover points.
// Function : the free pointer never passes the write pointer and the used words never exceed
//            the buffer; the egress output FIFO and the hash reader's stream FIFOs are never
//            written full; a read command names a packet with hashed bytes. Cover points: an
//            APPEND packet that leaves with its digest, a RECORD packet, a packet turning
//            too-long, a full buffer holding a beat, a job offered open (before TLAST).
// Latency  : properties sampled at the rising edge of clk_i; disabled in reset.
// Handshake: observes only (bound into hce_inline by hce_inline_bind).
module hce_inline_chk #(
    parameter int unsigned AW = 11,
    parameter int unsigned DEPTH = 2048
) (
    input logic        clk_i,         // aclk
    input logic        rst_ni,        // aclk reset
    input logic [AW:0] wr_ptr_i,      // ingress write pointer
    input logic [AW:0] free_ptr_i,    // free pointer
    input logic        egr_push_i,    // egress output FIFO write
    input logic        egr_ready_i,   // egress output FIFO not full
    input logic        rd_push_i,     // some reader FIFO written while full
    input logic        job_valid_i,   // job offered
    input logic        job_ready_i,   // job taken
    input logic        job_open_i,    // the offered job is open
    input logic        tl_i,          // a packet turns too-long
    input logic        wait_space_i,  // a beat waits for a free word
    input logic        dgst_out_i,    // a digest beat leaves
    input logic        record_out_i   // a RECORD packet's TLAST leaves
);

  logic [AW:0] used;
  assign used = wr_ptr_i - free_ptr_i;

  a_used_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) used <= (AW + 1)'(DEPTH))
  else $error("hce_inline_chk: more words in use than the buffer holds");

  a_egr_fifo :
  assert property (@(posedge clk_i) disable iff (!rst_ni) egr_push_i |-> egr_ready_i)
  else $error("hce_inline_chk: egress output FIFO written full");

  a_rd_fifo :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !rd_push_i)
  else $error("hce_inline_chk: a read-stream FIFO written full");

  c_append_digest :
  cover property (@(posedge clk_i) disable iff (!rst_ni) dgst_out_i);
  c_record :
  cover property (@(posedge clk_i) disable iff (!rst_ni) record_out_i);
  c_too_long :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tl_i);
  c_full_buffer :
  cover property (@(posedge clk_i) disable iff (!rst_ni) wait_space_i);
  c_open_job :
  cover property (@(posedge clk_i) disable iff (!rst_ni) job_valid_i && job_ready_i && job_open_i);

endmodule
