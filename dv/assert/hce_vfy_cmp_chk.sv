// hce_vfy_cmp_chk: bound checker of a verify compare channel (hce_vfy_cmp).
// Function : the out port's handshake; no primary word leaves before its copy word was taken
//            (words released below copy words stored, per job); in a cycle with a mismatch or
//            an early end the channel offers nothing new (only a stalled offer stays); after it
//            no DATA word leaves until the next allocation; a lane that honours the room output
//            is never refused in RUN; the job's STATUS word leaves only after both runs' STATUS
//            words are in; allocation only while idle. Cover points: a data mismatch at the
//            first, at a middle and at the last DATA word of the primary's output, a time-out,
//            an early end by each run.
// Latency  : properties sampled at the rising edge of clk_i; disabled in reset.
// Handshake: observes only.
module hce_vfy_cmp_chk
  import hce_pkg::*;
  import hce_disp_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input logic            alloc_i,
    input logic            busy_i,
    input logic            run_i,          // channel state VC_RUN
    input logic            end_i,          // channel state VC_END (offers its own STATUS word)
    input logic            prm_valid_i,
    input logic            prm_ready_i,
    input logic            prm_sts_i,      // the offered primary word is a STATUS word
    input logic            cpy_valid_i,
    input logic            cpy_ready_i,
    input logic            cpy_sts_i,      // the offered copy word is a STATUS word
    input logic            out_valid_i,
    input logic            out_ready_i,
    input hce_out_word_t   out_i,
    input logic            mismatch_i,     // the compared words differ, or the time-out expired
    input logic            err_end_i,      // a run ended with a non-OK STATUS word
    input logic            p_err_i,        // ... the primary's
    input logic            fault_valid_i,
    input hce_vfy_detail_t fault_detail_i
);

  // The simulator's first evaluation sees a clock edge with the registers' random initial
  // values before the bench has driven reset: properties are checked only after a reset.
  // A set-only flag of the checker, not design logic.
  logic armed_q;
  logic t0;  // before the first reset
  initial armed_q = 1'b0;
  // verilator lint_off LATCH
  always @(rst_ni) if (!rst_ni) armed_q = 1'b1;
  // verilator lint_on LATCH
  assign t0 = !armed_q;

  hce_hs_chk #(
      .WIDTH($bits(hce_out_word_t))
  ) u_out_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni && !t0),
      .valid_i(out_valid_i),
      .ready_i(out_ready_i),
      .data_i (out_i)
  );

  // Per-job counts: copy words stored, primary words released, primary DATA words taken.
  logic [15:0] cpy_cnt_q;
  logic [15:0] rel_cnt_q;
  logic [15:0] prm_data_q;
  logic        prm_sts_q;
  logic        cpy_sts_q;
  logic        stopped_q;
  logic        held_q;
  logic        mis_seen_q;
  logic [15:0] mis_idx_q;
  logic        mis_data_q;
  logic        rel_xfer;

  assign rel_xfer = out_valid_i && out_ready_i && !end_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpy_cnt_q  <= '0;
      rel_cnt_q  <= '0;
      prm_data_q <= '0;
      prm_sts_q  <= 1'b0;
      cpy_sts_q  <= 1'b0;
      stopped_q  <= 1'b0;
      held_q     <= 1'b0;
      mis_seen_q <= 1'b0;
      mis_idx_q  <= '0;
      mis_data_q <= 1'b0;
    end else begin
      held_q <= out_valid_i && !out_ready_i;
      if (alloc_i && !busy_i) begin
        cpy_cnt_q  <= '0;
        rel_cnt_q  <= '0;
        prm_data_q <= '0;
        prm_sts_q  <= 1'b0;
        cpy_sts_q  <= 1'b0;
        stopped_q  <= 1'b0;
        mis_seen_q <= 1'b0;
      end else begin
        if (cpy_valid_i && cpy_ready_i && run_i) begin
          cpy_cnt_q <= cpy_cnt_q + 1'b1;
        end
        if (rel_xfer) begin
          rel_cnt_q <= rel_cnt_q + 1'b1;
        end
        if (prm_valid_i && prm_ready_i && !prm_sts_i && !prm_sts_q) begin
          prm_data_q <= prm_data_q + 1'b1;
        end
        if (prm_valid_i && prm_ready_i && prm_sts_i) begin
          prm_sts_q <= 1'b1;
        end
        if (cpy_valid_i && cpy_ready_i && cpy_sts_i) begin
          cpy_sts_q <= 1'b1;
        end
        if (mismatch_i || err_end_i) begin
          stopped_q <= 1'b1;
        end
        if (fault_valid_i) begin
          mis_seen_q <= 1'b1;
          mis_idx_q  <= 16'(fault_detail_i.idx);
          mis_data_q <= (fault_detail_i.kind == VFY_KIND_DATA);
        end
      end
    end
  end

  // No primary word leaves before its copy word: the n-th released word had a copy word.
  a_copy_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni || t0)
      rel_xfer |-> (rel_cnt_q < cpy_cnt_q))
  else $error("hce_vfy_cmp_chk: a primary word left before its copy word");

  // A mismatch or an early end stops the stream in its cycle: only a stalled offer stays.
  a_stop_same_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni || t0)
      (mismatch_i || err_end_i) |-> (!out_valid_i || held_q))
  else $error("hce_vfy_cmp_chk: a new word offered in the cycle of a mismatch");

  // After the stop no new DATA word is offered.
  a_no_data_after_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni || t0)
      (stopped_q && out_valid_i && !held_q) |-> (out_i.kind == OUT_STATUS))
  else $error("hce_vfy_cmp_chk: a DATA word left after a mismatch");

  // The job's STATUS word leaves only after both runs' STATUS words are in.
  a_status_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni || t0)
      (out_valid_i && out_ready_i && (out_i.kind == OUT_STATUS)) |->
      (prm_sts_q && cpy_sts_q))
  else $error("hce_vfy_cmp_chk: job STATUS word before both runs' STATUS words");

  // A lane that starts bursts only on room is never refused while comparing.
  a_prm_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni || t0)
      (run_i && prm_valid_i) |-> prm_ready_i)
  else $error("hce_vfy_cmp_chk: primary FIFO full (a burst started without room)");

  a_cpy_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni || t0)
      (run_i && cpy_valid_i) |-> cpy_ready_i)
  else $error("hce_vfy_cmp_chk: copy FIFO full (a burst started without room)");

  a_detail_rsvd :
  assert property (@(posedge clk_i) disable iff (!rst_ni || t0)
      fault_valid_i |-> (fault_detail_i.rsvd == '0) && (fault_detail_i.kind != 2'd3))
  else $error("hce_vfy_cmp_chk: ST_FAULT detail with reserved bits or kind set");

  a_alloc_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni || t0) alloc_i |-> !busy_i)
  else $error("hce_vfy_cmp_chk: allocation of a busy channel");

  // Cover points, named after doc/testplan.rst. The last-word point is decided when the
  // primary's STATUS word is in.
  VFY_MISMATCH_FIRST :
  cover property (@(posedge clk_i) disable iff (!rst_ni || t0)
      fault_valid_i && (fault_detail_i.kind == VFY_KIND_DATA) && (fault_detail_i.idx == '0));

  VFY_MISMATCH_MIDDLE :
  cover property (@(posedge clk_i) disable iff (!rst_ni || t0)
      mis_seen_q && mis_data_q && prm_sts_q && (mis_idx_q != '0) &&
      ((mis_idx_q + 16'd1) < prm_data_q));

  VFY_MISMATCH_LAST :
  cover property (@(posedge clk_i) disable iff (!rst_ni || t0)
      mis_seen_q && mis_data_q && prm_sts_q && (mis_idx_q != '0) &&
      ((mis_idx_q + 16'd1) == prm_data_q));

  VFY_TIMEOUT :
  cover property (@(posedge clk_i) disable iff (!rst_ni || t0)
      fault_valid_i && (fault_detail_i.kind == VFY_KIND_TIMEOUT));

  VFY_ERROR_END__PRM :
  cover property (@(posedge clk_i) disable iff (!rst_ni || t0) err_end_i && p_err_i);

  VFY_ERROR_END__CPY :
  cover property (@(posedge clk_i) disable iff (!rst_ni || t0) err_end_i && !p_err_i);

endmodule
