// hce_ctx_valid: slot valid bits and invalidation reports of the context store.
// Function : one valid flop per slot. In each cycle a set_valid write sets its slot and every
//            invalidation clears its slot (INVAL ops of the RAM cycle, the register
//            invalidation, a user read with an uncorrectable word); a clear wins over a set of
//            the same slot in the same cycle. Every invalidation also marks its slot pending;
//            the pending slots are reported one per cycle, round-robin, on inval_valid_o /
//            inval_slot_o. A new invalidation of a slot whose report is still pending is
//            merged with it (one report, issued after both); one that arrives while the
//            slot's report is being issued gets a report of its own. None is lost.
// Latency  : set or clear in cycle t is seen on slot_valid_o in t + 1; rd_valid_o is the
//            slot's value after the updates of cycle t (combinational); a report is on
//            inval_valid_o from cycle t + 2 at the earliest.
// Handshake: none; inval_valid_o is a one-cycle pulse per report.
module hce_ctx_valid
  import hce_pkg::*;
#(
    parameter int unsigned NUM_CORES    = 4,
    parameter int unsigned NUM_CONTEXTS = 64
) (
    input  logic                                    clk_i,          // eclk
    input  logic                                    rst_ni,         // async reset, active low
    // Updates of this cycle
    input  logic                                    set_i,          // set_valid write
    input  logic [  CTX_SLOT_W-1:0]                 set_slot_i,     // its slot
    input  logic [   NUM_CORES-1:0]                 inv_valid_i,    // INVAL ops, per port
    input  logic [   NUM_CORES-1:0][CTX_SLOT_W-1:0] inv_slot_i,     // their slots
    input  logic                                    csr_valid_i,    // register invalidation
    input  logic [  CTX_SLOT_W-1:0]                 csr_slot_i,     // its slot (any value)
    input  logic                                    ecc_valid_i,    // uncorrectable user read
    input  logic [  CTX_SLOT_W-1:0]                 ecc_slot_i,     // its slot
    // Read of a valid bit in the RAM cycle
    input  logic [  CTX_SLOT_W-1:0]                 rd_slot_i,      // slot of the READ
    output logic                                    rd_valid_o,     // its valid bit, updated
    // State and reports
    output logic [NUM_CONTEXTS-1:0]                 slot_valid_o,   // valid bits
    output logic                                    inval_valid_o,  // invalidation report
    output logic [  CTX_SLOT_W-1:0]                 inval_slot_o    // its slot
);

  localparam int unsigned IDX_W = (NUM_CONTEXTS > 1) ? $clog2(NUM_CONTEXTS) : 1;

  if (NUM_CONTEXTS < 1 || NUM_CONTEXTS > (1 << CTX_SLOT_W)) begin : gen_err_contexts
    $error("hce_ctx_valid: NUM_CONTEXTS must be 1 to 64");
  end

  logic [NUM_CONTEXTS-1:0] valid_q;
  logic [NUM_CONTEXTS-1:0] valid_d;
  logic [NUM_CONTEXTS-1:0] set_vec;
  logic [NUM_CONTEXTS-1:0] clr_vec;
  logic [NUM_CONTEXTS-1:0] pend_q;
  logic [NUM_CONTEXTS-1:0] pend_d;
  logic [NUM_CONTEXTS-1:0] pick;
  logic [       IDX_W-1:0] pick_idx;
  logic                    inval_valid_q;
  logic [  CTX_SLOT_W-1:0] inval_slot_q;

  // Slot decodes. Slots at or above NUM_CONTEXTS match nothing.
  always_comb begin
    for (int unsigned s = 0; s < NUM_CONTEXTS; s++) begin
      set_vec[s] = set_i & (set_slot_i == CTX_SLOT_W'(s));
      clr_vec[s] = (csr_valid_i & (csr_slot_i == CTX_SLOT_W'(s))) |
          (ecc_valid_i & (ecc_slot_i == CTX_SLOT_W'(s)));
      for (int unsigned c = 0; c < NUM_CORES; c++) begin
        clr_vec[s] |= inv_valid_i[c] & (inv_slot_i[c] == CTX_SLOT_W'(s));
      end
    end
  end

  assign valid_d = (valid_q | set_vec) & ~clr_vec;

  // The RAM cycle's READ sees the updates of its own cycle.
  always_comb begin
    rd_valid_o = 1'b0;
    for (int unsigned s = 0; s < NUM_CONTEXTS; s++) begin
      rd_valid_o |= valid_d[s] & (rd_slot_i == CTX_SLOT_W'(s));
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Invalidation reports: pending slots, one report per cycle from a registered pick.
  // ---------------------------------------------------------------------------------------------
  hce_rr_arb #(
      .N(NUM_CONTEXTS)
  ) u_pick (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (pend_q),
      .accept_i (1'b1),
      .gnt_o    (pick),
      .gnt_idx_o(pick_idx)
  );

  assign pend_d = (pend_q & ~pick) | clr_vec;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q       <= '0;
      pend_q        <= '0;
      inval_valid_q <= 1'b0;
      inval_slot_q  <= '0;
    end else begin
      valid_q       <= valid_d;
      pend_q        <= pend_d;
      inval_valid_q <= |pend_q;
      if (|pend_q) begin
        inval_slot_q <= CTX_SLOT_W'(pick_idx);
      end
    end
  end

  assign slot_valid_o  = valid_q;
  assign inval_valid_o = inval_valid_q;
  assign inval_slot_o  = inval_slot_q;

endmodule
