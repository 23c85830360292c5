// hce_disp_res: context residency table of the dispatcher (eclk).
// Function : one record per core-lane of the context that a job saved there (slot, algorithm,
//            operation, phase; a 64-bit or Keccak job's record on lane 0 covers both halves).
//            Written when such a job ends ST_OK; dropped when a job is issued to a lane whose
//            halves overlap it, when a job on the same context is issued anywhere, and on a
//            context-store invalidation of the slot; a record counts only while the store's
//            valid bit of its slot is set, and is not written for a slot whose bit is clear
//            (the store's invalidation report may lag the bit). Keeps per entry and core-lane a hit
//            bit: the entry's job would start from that record (it restores a context of the
//            same slot, algorithm, operation and phase). Hit bits are computed when the entry
//            is written and when a record is written, so the selection reads flops only; a
//            dropped record masks its column at once, an invalidation in the same cycle.
// Latency  : records and hit bits change at the clock edge after the event; alloc_hit_o is
//            combinational for the bypass.
// Handshake: every input is a pulse or a level; no back pressure.
module hce_disp_res
  import hce_pkg::*;
  import hce_disp_pkg::*;
#(
    parameter  int unsigned NUM_CORES       = 4,
    parameter  int unsigned DISPATCH_WINDOW = 16,
    parameter  int unsigned NUM_CONTEXTS    = 64,
    localparam int unsigned NumTgt          = NUM_CORES * LANES,
    localparam int unsigned WinIdxW         = $clog2(DISPATCH_WINDOW)
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // Record written by a job that ended ST_OK and saved its context
    input  logic         [      NUM_CORES-1:0][ LANES-1:0] rec_set_i,
    input  hce_res_key_t                                   rec_set_key_i,
    input  logic                                           rec_set_wide_i,
    // Job loaded into the issue register: target, class, context slot if it uses one
    input  logic         [      NUM_CORES-1:0][ LANES-1:0] fill_tgt_i,
    input  logic                                           fill_pairs_i,
    input  logic                                           fill_ctx_user_i,
    input  logic         [                7:0]             fill_slot_i,
    // Context-store invalidation of a slot
    input  logic                                           ctx_inval_valid_i,
    input  logic         [     CTX_SLOT_W-1:0]             ctx_inval_slot_i,
    // Context-store slot valid bits (level): a record of a clear slot neither hits nor is kept
    input  logic         [   NUM_CONTEXTS-1:0]             ctx_slot_valid_i,
    // Entering job
    input  logic                                           alloc_i,
    input  logic         [        WinIdxW-1:0]             alloc_idx_i,
    input  hce_res_key_t                                   alloc_key_i,
    input  logic                                           alloc_restores_i,
    // Window entries' context keys
    input  hce_res_key_t [DISPATCH_WINDOW-1:0]             ent_key_i,
    input  logic         [DISPATCH_WINDOW-1:0]             ent_restores_i,
    // Hits: window entries and the entering job
    output logic         [DISPATCH_WINDOW-1:0][NumTgt-1:0] ent_hit_o,
    output logic         [         NumTgt-1:0]             alloc_hit_o
);

  if (NUM_CORES < 1 || NUM_CORES > MAX_CORES) begin : gen_err_cores
    $error("hce_disp_res: NUM_CORES must be 1..4");
  end
  if (DISPATCH_WINDOW < 4 || DISPATCH_WINDOW > MAX_WINDOW) begin : gen_err_window
    $error("hce_disp_res: DISPATCH_WINDOW must be 4..16");
  end
  if (NUM_CONTEXTS < 1 || NUM_CONTEXTS > 256) begin : gen_err_contexts
    $error("hce_disp_res: NUM_CONTEXTS must be 1..256");
  end

  // Slot valid bits widened to every 8-bit slot number (a slot at or above NUM_CONTEXTS is
  // never valid), so that a record's slot indexes them directly.
  logic [255:0] slot_valid_all;
  assign slot_valid_all = 256'(ctx_slot_valid_i);

  logic         [         NumTgt-1:0]             rec_valid_q;
  logic         [         NumTgt-1:0]             rec_wide_q;
  hce_res_key_t [         NumTgt-1:0]             rec_key_q;
  logic         [         NumTgt-1:0]             rec_set;
  logic         [         NumTgt-1:0]             rec_drop;
  logic         [         NumTgt-1:0]             fill_tgt;
  logic         [      NUM_CORES-1:0]             fill_core;
  logic         [DISPATCH_WINDOW-1:0][NumTgt-1:0] hit_q;

  assign rec_set  = rec_set_i;
  assign fill_tgt = fill_tgt_i;

  // Records as they are after this cycle's write; a drop compares against these, so that an
  // invalidation of the slot that is being saved in the same cycle wins over the write.
  hce_res_key_t [NumTgt-1:0] key_now;
  logic         [NumTgt-1:0] wide_now;
  logic         [NumTgt-1:0] valid_now;
  logic         [NumTgt-1:0] inval_cur;  // invalidation of a record's slot in this cycle
  logic         [NumTgt-1:0] slot_clr;  // the store's valid bit of a record's slot is clear
  logic                      set_slot_ok;  // ... of the slot of the record being written

  // The store sets a slot's valid bit when a save writes its metadata, before the saving job's
  // STATUS word leaves the cluster, and clears it at once on an invalidation, but reports the
  // invalidation (ctx_inval_valid_i) up to tens of cycles later. A record whose slot bit is
  // clear therefore describes a context the store no longer has: it does not hit, is dropped,
  // and is not written. This covers an invalidation between the save and the STATUS word, and
  // the report's lag; the pulse-based drop stays for a slot invalidated and saved again.
  assign set_slot_ok = slot_valid_all[rec_set_key_i.slot];

  always_comb begin
    for (int unsigned t = 0; t < NumTgt; t++) begin
      key_now[t]   = rec_set[t] ? rec_set_key_i : rec_key_q[t];
      wide_now[t]  = rec_set[t] ? rec_set_wide_i : rec_wide_q[t];
      valid_now[t] = (rec_set[t] && set_slot_ok) || rec_valid_q[t];
      inval_cur[t] = ctx_inval_valid_i && (rec_key_q[t].slot == 8'(ctx_inval_slot_i));
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < NumTgt; t++) begin
      slot_clr[t] = !slot_valid_all[rec_key_q[t].slot];
    end
  end

  // Drops. A job issued to core c uses both halves (64-bit, Keccak) or its lane's; a record
  // covers both halves (wide) or its lane's. A drop wins over a record written in the same
  // cycle.
  always_comb begin
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      fill_core[c] = |fill_tgt[LANES*c+:LANES];
    end
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      for (int unsigned l = 0; l < LANES; l++) begin
        rec_drop[LANES*c+l] = (fill_core[c] &&
                               (!fill_pairs_i || wide_now[LANES*c+l] || fill_tgt[LANES*c+l])) ||
            (fill_ctx_user_i && (key_now[LANES*c+l].slot == fill_slot_i)) ||
            (ctx_inval_valid_i && (key_now[LANES*c+l].slot == 8'(ctx_inval_slot_i))) ||
            !slot_valid_all[key_now[LANES*c+l].slot];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= '0;
    end else begin
      rec_valid_q <= (rec_valid_q | rec_set) & ~rec_drop;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned t = 0; t < NumTgt; t++) begin
      if (rec_set[t]) begin
        rec_wide_q[t] <= rec_set_wide_i;
        rec_key_q[t]  <= rec_set_key_i;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Hit bits. A record goes valid only from invalid (a lane holds a job, which dropped its
  // record, before the job's end writes a new one), so a hit bit is recomputed whenever its
  // column is written and is masked by the record's valid bit otherwise. An invalidation in
  // the cycle of a decision, or a clear slot valid bit, masks the hit at once.
  // ---------------------------------------------------------------------------------------------
  logic [DISPATCH_WINDOW-1:0] set_match;
  logic [         NumTgt-1:0] rec_live;

  assign rec_live = rec_valid_q & ~inval_cur & ~slot_clr;

  always_comb begin
    for (int unsigned t = 0; t < NumTgt; t++) begin
      alloc_hit_o[t] = rec_live[t] && alloc_restores_i && (rec_key_q[t] == alloc_key_i);
    end
    for (int unsigned i = 0; i < DISPATCH_WINDOW; i++) begin
      set_match[i] = ent_restores_i[i] && (rec_set_key_i == ent_key_i[i]);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < DISPATCH_WINDOW; i++) begin
      for (int unsigned t = 0; t < NumTgt; t++) begin
        if (alloc_i && (alloc_idx_i == WinIdxW'(i))) begin
          hit_q[i][t] <= valid_now[t] && alloc_restores_i && (key_now[t] == alloc_key_i);
        end else if (rec_set[t]) begin
          hit_q[i][t] <= set_match[i];
        end
      end
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < DISPATCH_WINDOW; i++) begin
      ent_hit_o[i] = hit_q[i] & rec_live;
    end
  end

endmodule
