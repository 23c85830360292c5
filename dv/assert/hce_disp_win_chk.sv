// hce_disp_win_chk: ordering-matrix checker of the dispatcher's job window (concurrent SVA,
// bound into hce_disp_win), the properties proved by dv/formal/hce_disp_order_formal.
// Function : the arrival relation is a strict total order of the valid entries (irreflexive,
//            exactly one of two entries older, transitive); the entry allocated in a cycle is
//            younger than every other valid entry in the next; the queue and context matrices
//            equal the arrival order restricted to the same queue and to a context conflict
//            (same slot, both using it, not both only reading it); an entry's order allows its
//            start exactly when it waits, no older entry of its queue waits and no older
//            conflicting entry is in the window.
// Latency  : properties sampled at the rising edge of clk_i; disabled in reset.
// Handshake: observes only.
module hce_disp_win_chk
  import hce_pkg::*;
#(
    parameter  int unsigned DISPATCH_WINDOW = 16,
    localparam int unsigned WinIdxW         = $clog2(DISPATCH_WINDOW)
) (
    input logic clk_i,  // eclk
    input logic rst_ni,  // reset
    input logic [DISPATCH_WINDOW-1:0] valid_i,  // entry used
    input logic [DISPATCH_WINDOW-1:0] waiting_i,  // entry WAIT
    input logic [DISPATCH_WINDOW-1:0][DISPATCH_WINDOW-1:0] older_i,  // [i][j]
    input logic [DISPATCH_WINDOW-1:0][DISPATCH_WINDOW-1:0] blk_queue_i,  // [i][j]
    input logic [DISPATCH_WINDOW-1:0][DISPATCH_WINDOW-1:0] blk_ctx_i,  // [i][j]
    input logic [QID_W-1:0] queue_i         // entry queue
    [DISPATCH_WINDOW],
    input logic [DISPATCH_WINDOW-1:0] ctx_user_i,  // uses ctx
    input logic [DISPATCH_WINDOW-1:0] ctx_rdonly_i,  // reads only
    input hce_core_job_t [DISPATCH_WINDOW-1:0] job_i,  // payload
    input logic [DISPATCH_WINDOW-1:0] ord_ok_i,  // may start
    input logic alloc_i,  // entering
    input logic [WinIdxW-1:0] alloc_idx_i  // its entry
);

  logic [DISPATCH_WINDOW-1:0][DISPATCH_WINDOW-1:0] same_queue;
  logic [DISPATCH_WINDOW-1:0][DISPATCH_WINDOW-1:0] conflict;
  logic [DISPATCH_WINDOW-1:0][DISPATCH_WINDOW-1:0] older_t;  // [i][j]: j older than i

  always_comb begin
    for (int unsigned i = 0; i < DISPATCH_WINDOW; i++) begin
      for (int unsigned j = 0; j < DISPATCH_WINDOW; j++) begin
        same_queue[i][j] = (queue_i[i] == queue_i[j]);
        conflict[i][j] = ctx_user_i[i] && ctx_user_i[j] && !(ctx_rdonly_i[i] && ctx_rdonly_i[j]) &&
            (job_i[i].ctx_slot == job_i[j].ctx_slot);
        older_t[i][j] = older_i[j][i];
      end
    end
  end

  for (genvar i = 0; i < DISPATCH_WINDOW; i++) begin : gen_row
    logic [DISPATCH_WINDOW-1:0] others;
    assign others = valid_i & ~(DISPATCH_WINDOW'(1) << i);

    a_irreflexive :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     valid_i[i] |-> !older_i[i][i] && !blk_queue_i[i][i] && !blk_ctx_i[i][i])
    else $error("hce_disp_win_chk: entry %0d ordered against itself", i);

    // Exactly one of two valid entries is the older.
    a_total :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     valid_i[i] |-> ((older_i[i] ^ older_t[i]) & others) == others)
    else $error("hce_disp_win_chk: entry %0d not ordered against every valid entry", i);

    a_queue_matrix :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     valid_i[i] |->
                     (blk_queue_i[i] & others) == (older_t[i] & same_queue[i] & others))
    else $error("hce_disp_win_chk: queue matrix row %0d differs from the arrival order", i);

    a_ctx_matrix :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     valid_i[i] |-> (blk_ctx_i[i] & others) == (older_t[i] & conflict[i] & others))
    else $error("hce_disp_win_chk: context matrix row %0d differs from the arrival order", i);

    a_order_ok :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     ord_ok_i[i] == (waiting_i[i] &&
                                     ((older_t[i] & same_queue[i] & others & waiting_i) == '0) &&
                                     ((older_t[i] & conflict[i] & others) == '0)))
    else $error("hce_disp_win_chk: start order of entry %0d wrong", i);

    a_entering_youngest :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     alloc_i && (alloc_idx_i == WinIdxW'(i)) |=>
                     ((older_t[i] & others) == others) && ((older_i[i] & others) == '0))
    else $error("hce_disp_win_chk: entering job in entry %0d not the youngest", i);

    for (genvar j = 0; j < DISPATCH_WINDOW; j++) begin : gen_col
      // Transitive: every valid entry younger than j is younger than i when j is.
      a_transitive :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       valid_i[i] && valid_i[j] && older_i[i][j] |->
                       (older_i[j] & valid_i & ~older_i[i]) == '0)
      else $error("hce_disp_win_chk: arrival order of %0d, %0d not transitive", i, j);
    end
  end

endmodule
