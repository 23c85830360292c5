// hce_disp_order_formal: SymbiYosys wrapper of hce_disp_win, the dispatcher's job window, in a
// small configuration (1 core, 2 queues, window of 4).
// Function : engine commands, STATUS words and issue decisions are free, within the
//            selection's rules (a window entry is filled only when its order allows it, at most
//            one per cycle; the bypass only for an entering job whose order allows it; a core
//            accepts only the issue register's job); reset in the first cycle. Properties of
//            the ordering matrices (also in hce_disp_win_chk, bound in simulation): the arrival
//            relation is a strict total order of the valid entries (irreflexive, exactly one
//            of two entries older, transitive); an entering job is younger than every valid
//            entry; an entry's order allows its start exactly when it waits, no older entry of
//            its queue waits and no older entry that conflicts on its context (same slot, both
//            using it, not both only reading it) is in the window.
// Latency  : none (properties only).
// Handshake: none.
module hce_disp_order_formal
  import hce_pkg::*;
  import hce_disp_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input logic               cmd_valid_i,
    input hce_eng_cmd_t       cmd_i,
    input logic         [3:0] fill_ent_i,
    input logic               fill_bypass_i,
    input logic         [3:0] accept_ent_i,
    input logic               done_valid_i,
    input hce_done_t          done_i,
    input logic               sts_ready_i
);

  localparam int unsigned W = 4;

  logic                cmd_ready;
  logic                alloc;
  logic [  1:0]        alloc_idx;
  logic                alloc_ord_ok;
  logic [W-1:0]        ent_ord_ok;
  logic [W-1:0][W-1:0] older;
  logic [W-1:0]        ent_valid;
  logic                init_q = 1'b1;

  hce_disp_win #(
      .NUM_CORES      (1),
      .NUM_QUEUES     (2),
      .DISPATCH_WINDOW(W)
  ) u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cmd_valid_i      (cmd_valid_i),
      .cmd_ready_o      (cmd_ready),
      .cmd_i            (cmd_i),
      .alloc_o          (alloc),
      .alloc_idx_o      (alloc_idx),
      .alloc_job_o      (),
      .alloc_ord_ok_o   (alloc_ord_ok),
      .alloc_pairs_o    (),
      .alloc_key_o      (),
      .alloc_restores_o (),
      .alloc_vfy_o      (),
      .ent_ord_ok_o     (ent_ord_ok),
      .ent_pairs_o      (),
      .older_o          (older),
      .ent_job_o        (),
      .ent_key_o        (),
      .ent_restores_o   (),
      .ent_vfy_o        (),
      .fill_ent_i       (fill_ent_i),
      .fill_bypass_i    (fill_bypass_i),
      .fill_core_i      (1'b0),
      .fill_lane_i      (1'b0),
      .fill_cpy_core_i  (1'b0),
      .fill_cpy_lane_i  (1'b0),
      .accept_ent_i     (accept_ent_i),
      .done_valid_i     (done_valid_i),
      .done_i           (done_i),
      .release_o        (),
      .rec_set_o        (),
      .rec_set_key_o    (),
      .rec_set_wide_o   (),
      .abort_o          (),
      .sts_valid_o      (),
      .sts_ready_i      (sts_ready_i),
      .sts_o            (),
      .retry_evt_valid_o(),
      .retry_evt_o      (),
      .ent_valid_o      (ent_valid),
      .ent_running_o    (),
      .win_count_o      (),
      .job_taken_o      (),
      .job_aborted_o    (),
      .bad_job_id_o     ()
  );

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // Environment: the selection's rules.
  logic [W-1:0] issue_ent;
  always_comb begin
    for (int unsigned i = 0; i < W; i++) begin
      issue_ent[i] = (u_dut.ent_state_q[i] == ENT_ISSUE);
    end
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
    assume ((fill_ent_i & (fill_ent_i - 4'd1)) == 4'd0);
    assume ((fill_ent_i & ~ent_ord_ok) == '0);
    if (fill_bypass_i) begin
      assume (alloc && alloc_ord_ok && (fill_ent_i == '0));
    end
    assume ((accept_ent_i & ~issue_ent) == '0);
  end

  // Entry relations (from the entry payload).
  logic [W-1:0] waiting;
  logic [W-1:0][W-1:0] same_queue;  // [i][j]: entries i and j of one queue
  logic [W-1:0][W-1:0] ctx_conflict;  // [i][j]: i and j may not run together on a context
  always_comb begin
    for (int unsigned i = 0; i < W; i++) begin
      waiting[i] = (u_dut.ent_state_q[i] == ENT_WAIT);
      for (int unsigned j = 0; j < W; j++) begin
        same_queue[i][j] = (u_dut.ent_queue_q[i] == u_dut.ent_queue_q[j]);
        ctx_conflict[i][j] = u_dut.ent_ctx_user_q[i] && u_dut.ent_ctx_user_q[j] &&
            !(u_dut.ent_ctx_rdonly_q[i] && u_dut.ent_ctx_rdonly_q[j]) &&
            (u_dut.ent_job_q[i].ctx_slot == u_dut.ent_job_q[j].ctx_slot);
      end
    end
  end

  // The entry allocated in the last cycle.
  logic       alloc_q;
  logic [1:0] alloc_idx_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q     <= 1'b0;
      alloc_idx_q <= '0;
    end else begin
      alloc_q     <= alloc;
      alloc_idx_q <= alloc_idx;
    end
  end

  logic [W-1:0] blocked_queue;
  logic [W-1:0] blocked_ctx;
  always_comb begin
    for (int unsigned i = 0; i < W; i++) begin
      blocked_queue[i] = 1'b0;
      blocked_ctx[i]   = 1'b0;
      for (int unsigned j = 0; j < W; j++) begin
        if (ent_valid[j] && older[j][i]) begin
          blocked_queue[i] = blocked_queue[i] || (waiting[j] && same_queue[i][j]);
          blocked_ctx[i]   = blocked_ctx[i] || ctx_conflict[i][j];
        end
      end
    end
  end

  always_comb begin
    if (rst_ni && !init_q) begin
      for (int unsigned i = 0; i < W; i++) begin
        if (ent_valid[i]) begin
          assert (!older[i][i] && !u_dut.blk_queue_q[i][i] && !u_dut.blk_ctx_q[i][i]);
          assert (ent_ord_ok[i] == (waiting[i] && !blocked_queue[i] && !blocked_ctx[i]));
        end else begin
          assert (!ent_ord_ok[i]);
        end
        for (int unsigned j = 0; j < W; j++) begin
          if (i != j && ent_valid[i] && ent_valid[j]) begin
            assert (older[i][j] != older[j][i]);
            // The matrices the order check reads agree with the arrival order.
            assert (u_dut.blk_queue_q[i][j] == (older[j][i] && same_queue[i][j]));
            assert (u_dut.blk_ctx_q[i][j] == (older[j][i] && ctx_conflict[i][j]));
            for (int unsigned k = 0; k < W; k++) begin
              if (ent_valid[k] && older[i][j] && older[j][k]) begin
                assert (older[i][k]);
              end
            end
          end
        end
        if (alloc_q && ent_valid[i] && (2'(i) != alloc_idx_q)) begin
          assert (older[i][alloc_idx_q] && !older[alloc_idx_q][i]);
        end
      end
    end
  end

endmodule
