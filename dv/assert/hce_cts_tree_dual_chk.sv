// hce_cts_tree_dual_chk: checker of the two tree contexts of one core (concurrent SVA).
// Function : lane 1 serves one context at a time (context 0's lane 1 of a paired tree and
//            context 1's lane 0 never offer a pass or a message word, nor expect feedback, at
//            once); a context 1 start only with lane 1 not a running paired tree's partner;
//            the output port carries one context's burst at a time and no two bursts start in
//            one cycle (the core's spill sequence order); both contexts count the same spill
//            sequence; one injection per arm across the banks; bank 1's RAS queues never refuse
//            a report (the merge is lossless). Covers: both contexts running, a bank-1 event
//            queued behind a bank-0 one, a bank-1 event queued behind an older queued one.
// Latency  : properties sampled at the rising edge of clk_i; disabled in reset.
// Handshake: observes only.
module hce_cts_tree_dual_chk
  import hce_pkg::*;
#(
    parameter int unsigned JOBS = 2
) (
    input logic                       clk_i,       // eclk
    input logic                       rst_ni,      // reset, active low
    input logic [JOBS-1:0][LANES-1:0] pass_valid,  // per context and its lane
    input logic [JOBS-1:0][LANES-1:0] pad_valid,   // per context and its lane
    input logic [JOBS-1:0]            fb_expect,   // context 0: lane 1, context 1: lane 0
    input logic [JOBS-1:0]            start,       // context starts
    input logic                       pair,        // context 0's start is a paired tree
    input logic [JOBS-1:0]            job_open,    // context runs a job
    input logic                       pair_open,   // context 0's job is paired, lane 1 kept
    input logic [JOBS-1:0]            out_valid,   // context offers an output word
    input logic [JOBS-1:0]            out_start,   // context starts a burst
    input logic [JOBS-1:0][      7:0] spill_cnt,   // each context's spill sequence count
    input logic [JOBS-1:0]            inj_fired,   // injection applied in the bank
    input logic [JOBS-1:0]            evt_any,     // bank's read event
    input logic                       evq_push,    // a bank-1 event enters its queue
    input logic                       evq_ready,   // ... the queue has room
    input logic                       evq_busy,    // ... the queue holds one
    input logic                       scq_push,    // a bank-1 scrub report enters its queue
    input logic                       scq_ready    // ... the queue has room
);

  a_lane1_pass_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(pass_valid[0][1] && pass_valid[1][0]))
  else $error("hce_cts_tree_dual_chk: both contexts offer a pass on lane 1");

  a_lane1_pad_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(pad_valid[0][1] && pad_valid[1][0]))
  else $error("hce_cts_tree_dual_chk: both contexts offer a message word on lane 1");

  a_lane1_fb_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(fb_expect[0] && fb_expect[1]))
  else $error("hce_cts_tree_dual_chk: both contexts expect lane 1's feedback");

  a_ctx1_start_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start[1] |-> !pair_open && !(start[0] && pair))
  else $error("hce_cts_tree_dual_chk: context 1 started while lane 1 is a partner");

  a_out_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(out_valid[0] && out_valid[1]))
  else $error("hce_cts_tree_dual_chk: both contexts offer an output word");

  a_out_start_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(out_start[0] && out_start[1]))
  else $error("hce_cts_tree_dual_chk: two bursts start in one cycle");

  a_spill_cnt_same :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spill_cnt[0] == spill_cnt[1])
  else $error("hce_cts_tree_dual_chk: the contexts count different spill sequences");

  a_inj_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(inj_fired[0] && inj_fired[1]))
  else $error("hce_cts_tree_dual_chk: one injection arm fired in both banks");

  a_evq_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) evq_push |-> evq_ready)
  else $error("hce_cts_tree_dual_chk: bank 1's event queue full, an ECC event is lost");

  a_scq_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) scq_push |-> scq_ready)
  else $error("hce_cts_tree_dual_chk: bank 1's scrub-report queue full, a report is lost");

  c_both_open :
  cover property (@(posedge clk_i) disable iff (!rst_ni) job_open[0] && job_open[1]);

  c_evt_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni) evt_any[0] && evt_any[1]);

  c_evt_queued_behind :
  cover property (@(posedge clk_i) disable iff (!rst_ni) evq_busy && evq_push);

endmodule
