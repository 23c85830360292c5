// hce_ctx_sweep: zeroing of the context store after reset, slot by slot, beside the traffic.
// Function : after reset no slot is clean. The sweep writes zero to the CTX_SLOT_WORDS words
//            of one slot in cycles the RAM write port is free (no cluster WRITE in the RAM
//            cycle), then marks the slot clean and takes the next: the lowest slot that a
//            cluster WRITE waits for, else the lowest slot not yet clean. A cluster WRITE is
//            granted only for a clean slot, so a save never shares a slot with words left from
//            before the reset; a READ of a slot that is not clean is answered with zero and no
//            RAM access (such a slot was never saved since the reset and is not valid).
// Latency  : NUM_CONTEXTS * CTX_SLOT_WORDS free write cycles in all; the first WRITE of a slot
//            that is not yet clean waits for the rest of the slot being swept, the slots that
//            other clusters' WRITEs wait for at a lower index, and its own slot: at most
//            (NUM_CORES + 1) * CTX_SLOT_WORDS write-port cycles free of cluster WRITEs.
// Handshake: wr_en_o is a write in this cycle (the caller gives it the write port whenever
//            wr_free_i); clean_o and done_o are flops.
module hce_ctx_sweep
  import hce_pkg::*;
#(
    parameter  int unsigned NUM_CONTEXTS = 64,
    localparam int unsigned RAM_ADDR_W   = $clog2(NUM_CONTEXTS * CTX_SLOT_WORDS)
) (
    input  logic                    clk_i,      // eclk
    input  logic                    rst_ni,     // async reset, active low
    input  logic [NUM_CONTEXTS-1:0] want_i,     // a cluster WRITE waits for this slot
    input  logic                    wr_free_i,  // the RAM write port is free in this cycle
    output logic                    wr_en_o,    // zero write in this cycle
    output logic [  RAM_ADDR_W-1:0] wr_addr_o,  // its word address
    output logic [NUM_CONTEXTS-1:0] clean_o,    // slot swept since reset
    output logic                    done_o      // every slot clean
);

  localparam int unsigned SlotIdxW = (NUM_CONTEXTS > 1) ? $clog2(NUM_CONTEXTS) : 1;

  if (NUM_CONTEXTS < 1 || NUM_CONTEXTS > (1 << CTX_SLOT_W)) begin : gen_err_contexts
    $error("hce_ctx_sweep: NUM_CONTEXTS must be 1 to 64");
  end

  logic [NUM_CONTEXTS-1:0] clean_q;
  logic                    busy_q;  // a slot is being swept
  logic [    SlotIdxW-1:0] slot_q;
  logic [  CTX_WIDX_W-1:0] widx_q;
  logic                    done_q;
  logic [NUM_CONTEXTS-1:0] clean_eff;  // clean after this cycle
  logic [NUM_CONTEXTS-1:0] cand;
  logic [    SlotIdxW-1:0] next_slot;
  logic                    last;

  assign wr_en_o = busy_q && wr_free_i;
  assign last    = wr_en_o && (widx_q == CTX_WIDX_W'(CTX_SLOT_WORDS - 1));

  // Next slot: a wanted one first, else any that is not clean (lowest index).
  always_comb begin
    clean_eff = clean_q;
    if (last) begin
      clean_eff[slot_q] = 1'b1;
    end
    cand = ((want_i & ~clean_eff) != '0) ? (want_i & ~clean_eff) : ~clean_eff;
    next_slot = '0;
    for (int s = NUM_CONTEXTS - 1; s >= 0; s--) begin
      if (cand[s]) begin
        next_slot = SlotIdxW'(s);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clean_q <= '0;
      busy_q  <= 1'b0;
      slot_q  <= '0;
      widx_q  <= '0;
      done_q  <= 1'b0;
    end else begin
      if (!busy_q || last) begin
        busy_q <= (cand != '0);
        slot_q <= next_slot;
        widx_q <= '0;
      end else if (wr_en_o) begin
        widx_q <= widx_q + CTX_WIDX_W'(1);
      end
      clean_q <= clean_eff;
      done_q  <= &clean_eff;
    end
  end

  if (NUM_CONTEXTS > 1) begin : gen_addr
    assign wr_addr_o = RAM_ADDR_W'({slot_q, widx_q});
  end else begin : gen_addr_one
    assign wr_addr_o = RAM_ADDR_W'(widx_q);
  end

  assign clean_o = clean_q;
  assign done_o  = done_q;

endmodule
