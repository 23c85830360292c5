// hce_eng_regs: engine-domain registers behind the CSR crossing (eclk).
// Function : answers the CSR requests that the CSR block forwards to the engine domain. The
//            block at ENG_REG_BASE + EREG_* shows the dispatcher state, the lane state of every
//            core and four event counters (jobs taken, jobs ended, jobs aborted before they
//            ran, RAS events lost, with a sticky bit per source); a write to a counter clears
//            it. The engine copies of REG_INJECT, REG_INJECT_BITS and REG_SCRUB_CTRL
//            (hce_inj_regs, also in the CSR block's RAS unit) drive the state-bank parity and
//            midstate injection of the inject core field's core, the context-store, key-store
//            and node-stack injection and the engine scrub control; the arm clears when the
//            armed target reports its flip. REG_CTX_INVALIDATE pulses an invalidation to the
//            context store; REG_CTX_VALID_LO/HI, REG_KEY_STATUS and REG_KEY_PENDING read the
//            stores' slot bits (writes ignored, OKAY); EREG_TREE_LIMIT holds every core's
//            node-stack limit; EREG_CG_CTRL disables the idle clock gating, EREG_CG_GATED + 4c
//            counts core c's gated cycles; EREG_ENT_* are the masked Keccak registers (read
//            zero and ignore writes without MASKED_KECCAK). A write to a read-only register
//            answers SLVERR and changes nothing, as does any access to an address that names
//            no register and any unaligned access.
// Latency  : the response is registered, one cycle after the request; one request at a time.
// Handshake: req_* and rsp_* are valid/ready; the next request is taken after the response;
//            injection and scrub outputs are levels, ctx_inval_valid_o a one-cycle pulse.
module hce_eng_regs
  import hce_pkg::*;
  import hce_disp_pkg::*;
#(
    parameter int unsigned NUM_CORES = 4,
    parameter int unsigned DISPATCH_WINDOW = 16,
    parameter int unsigned NUM_CONTEXTS = 64,
    parameter int unsigned NUM_KEYS = 16,
    parameter bit VERIFY = 0,  // recomputation: silent state-bank faults
    parameter bit MASKED_KECCAK = 0,  // masked Keccak registers present
    localparam int unsigned WinCntW = $clog2(DISPATCH_WINDOW + 1),
    localparam int unsigned EntCntW = $clog2(NUM_CORES + 1),
    localparam int unsigned NumRasSrc = 4 * MAX_CORES + 5 + (MASKED_KECCAK ? 2 : 0)
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    // CSR requests and responses (through the CSR crossing)
    input  logic                                             req_valid_i,
    output logic                                             req_ready_o,
    input  hce_csr_req_t                                     req_i,
    output logic                                             rsp_valid_o,
    input  logic                                             rsp_ready_i,
    output hce_csr_rsp_t                                     rsp_o,
    // Dispatcher state and events
    input  logic                                             disp_idle_i,
    input  logic                                             disp_issue_pending_i,
    input  logic            [        WinCntW-1:0]            disp_win_count_i,
    input  logic            [DISPATCH_WINDOW-1:0]            disp_win_valid_i,
    input  logic            [DISPATCH_WINDOW-1:0]            disp_win_running_i,
    input  logic            [      NUM_CORES-1:0][LANES-1:0] disp_lane_assigned_i,
    input  logic                                             disp_job_taken_i,
    input  logic                                             disp_job_aborted_i,
    input  logic                                             disp_bad_job_id_i,
    // A STATUS word has passed the output arbiter, and its status (ST_RETRY ends no job)
    input  logic                                             arb_done_valid_i,
    input  hce_status_e                                      arb_done_status_i,
    // Cluster lane state
    input  logic            [      NUM_CORES-1:0][LANES-1:0] cl_lane_busy_i,
    input  logic            [      NUM_CORES-1:0][LANES-1:0] cl_lane_sha256_i,
    // RAS events lost by the RAS event collector, one bit per source
    input  logic            [      NumRasSrc-1:0]            ras_drop_i,
    // Injection into the engine's protected state (engine copy of REG_INJECT)
    output hce_ecc_inj_t    [      NUM_CORES-1:0]            par_inj_o,
    input  logic            [      NUM_CORES-1:0]            par_inj_fired_i,
    output hce_ecc_inj_t    [      NUM_CORES-1:0]            mid_inj_o,
    // Silent state-bank fault per core (VERIFY: REG_INJECT[6] with the state-bank target)
    output hce_ecc_inj_t    [      NUM_CORES-1:0]            sinj_o,
    input  logic            [      NUM_CORES-1:0]            mid_inj_fired_i,
    output hce_ecc_inj_t                                     ctx_inj_o,
    input  logic                                             ctx_inj_fired_i,
    output hce_ecc_inj_t                                     key_inj_o,
    output logic                                             key_inj_share1_o,
    input  logic                                             key_inj_fired_i,
    output hce_ecc_inj_t    [      NUM_CORES-1:0]            stack_inj_o,
    input  logic            [      NUM_CORES-1:0]            stack_inj_fired_i,
    // Injection allowed: life-cycle enable and not INJ_LOCK (synchronized in hce_cdc)
    input  logic                                             inj_allow_i,
    // Scrub control of the engine's RAMs (engine copy of REG_SCRUB_CTRL)
    output hce_scrub_ctrl_t                                  scrub_o,
    // Context store: invalidation and slot valid bits
    output logic                                             ctx_inval_valid_o,
    output logic            [     CTX_SLOT_W-1:0]            ctx_inval_slot_o,
    input  logic            [   NUM_CONTEXTS-1:0]            ctx_slot_valid_i,
    // Key store slot state
    input  logic            [       NUM_KEYS-1:0]            key_slot_valid_i,
    input  logic            [       NUM_KEYS-1:0]            key_slot_pending_i,
    // Node-stack limit per core (EREG_TREE_LIMIT)
    output logic            [      NUM_CORES-1:0][      7:0] tree_limit_o,
    // Idle clock gating: disable (EREG_CG_CTRL), gated cycles of each cluster
    output logic                                             cg_disable_o,
    input  logic            [      NUM_CORES-1:0]            cl_cg_gated_i,
    // ST_FAULT ends of verified jobs, per compare channel (VERIFY; ignored otherwise)
    input  logic            [      NUM_CORES-1:0]            vfy_fault_valid_i,
    input  hce_vfy_fault_t  [      NUM_CORES-1:0]            vfy_fault_i,
    // Masked Keccak: entropy state per core, per-cycle counts, time-out and reseed interval
    input  logic            [      NUM_CORES-1:0]            ent_seeded_i,
    input  logic            [      NUM_CORES-1:0]            ent_pending_i,
    input  logic            [      NUM_CORES-1:0]            ent_wait_i,
    input  logic            [        EntCntW-1:0]            ent_wait_cnt_i,
    input  logic            [        EntCntW-1:0]            ent_rep_cnt_i,
    output logic            [               31:0]            ent_timeout_o,
    output logic            [               15:0]            reseed_perms_o
);

  if (NUM_CORES < 1 || NUM_CORES > MAX_CORES) begin : gen_err_cores
    $error("hce_eng_regs: NUM_CORES must be 1..4");
  end
  if (DISPATCH_WINDOW < 4 || DISPATCH_WINDOW > MAX_WINDOW) begin : gen_err_window
    $error("hce_eng_regs: DISPATCH_WINDOW must be 4..16");
  end
  if (NUM_CONTEXTS < 4 || NUM_CONTEXTS > MAX_CONTEXTS) begin : gen_err_contexts
    $error("hce_eng_regs: NUM_CONTEXTS must be 4..64");
  end
  if (NUM_KEYS < 2 || NUM_KEYS > MAX_KEYS) begin : gen_err_keys
    $error("hce_eng_regs: NUM_KEYS must be 2..16");
  end

  // The engine registers sit in one 256-byte block at ENG_REG_BASE.
  localparam int unsigned OffW = EREG_BLOCK_W;
  localparam logic [CSR_ADDR_W-1:0] EngBase = CSR_ADDR_W'(ENG_REG_BASE);

  typedef enum logic [4:0] {
    SEL_NONE,
    SEL_DISP_STATUS,
    SEL_LANE_BUSY,
    SEL_LANE_SHA256,
    SEL_LANE_ASSIGNED,
    SEL_WIN_VALID,
    SEL_WIN_RUNNING,
    SEL_JOBS_IN,
    SEL_JOBS_DONE,
    SEL_JOBS_ABORTED,
    SEL_RAS_DROPPED,
    SEL_INJECT,
    SEL_INJECT_BITS,
    SEL_SCRUB_CTRL,
    SEL_CTX_INVALIDATE,
    SEL_CTX_VALID_LO,
    SEL_CTX_VALID_HI,
    SEL_KEY_STATUS,
    SEL_KEY_PENDING,
    SEL_TREE_LIMIT,
    SEL_CG_CTRL,
    SEL_CG_GATED,
    SEL_VFY_FAULT_CNT,
    SEL_VFY_FAULT_LAST,
    SEL_ENT_STATUS,
    SEL_ENT_WAITS,
    SEL_ENT_TIMEOUT,
    SEL_RESEED_PERMS,
    SEL_ENT_REPEAT
  } hce_ereg_sel_e;

  // ---------------------------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------------------------
  hce_ereg_sel_e sel;
  logic [OffW-1:0] req_off;
  logic req_in_block;
  logic [CSR_ADDR_W-1:0] req_word;  // word address: the registers held on both sides ignore
                                    // the byte offset, as the CSR block's copies do

  assign req_off      = req_i.addr[OffW-1:0];
  assign req_in_block = (req_i.addr[CSR_ADDR_W-1:OffW] == EngBase[CSR_ADDR_W-1:OffW]);
  assign req_word     = {req_i.addr[CSR_ADDR_W-1:2], 2'b00};

  always_comb begin
    sel = SEL_NONE;
    if (req_word == CSR_ADDR_W'(REG_INJECT)) begin
      sel = SEL_INJECT;
    end else if (req_word == CSR_ADDR_W'(REG_INJECT_BITS)) begin
      sel = SEL_INJECT_BITS;
    end else if (req_word == CSR_ADDR_W'(REG_SCRUB_CTRL)) begin
      sel = SEL_SCRUB_CTRL;
    end else if (req_i.addr == CSR_ADDR_W'(REG_CTX_INVALIDATE)) begin
      sel = SEL_CTX_INVALIDATE;
    end else if (req_i.addr == CSR_ADDR_W'(REG_CTX_VALID_LO)) begin
      sel = SEL_CTX_VALID_LO;
    end else if (req_i.addr == CSR_ADDR_W'(REG_CTX_VALID_HI)) begin
      sel = SEL_CTX_VALID_HI;
    end else if (req_i.addr == CSR_ADDR_W'(REG_KEY_STATUS)) begin
      sel = SEL_KEY_STATUS;
    end else if (req_i.addr == CSR_ADDR_W'(REG_KEY_PENDING)) begin
      sel = SEL_KEY_PENDING;
    end else if (req_in_block) begin
      case (32'(req_off))
        EREG_DISP_STATUS:   sel = SEL_DISP_STATUS;
        EREG_LANE_BUSY:     sel = SEL_LANE_BUSY;
        EREG_LANE_SHA256:   sel = SEL_LANE_SHA256;
        EREG_LANE_ASSIGNED: sel = SEL_LANE_ASSIGNED;
        EREG_WIN_VALID:     sel = SEL_WIN_VALID;
        EREG_WIN_RUNNING:   sel = SEL_WIN_RUNNING;
        EREG_JOBS_IN:       sel = SEL_JOBS_IN;
        EREG_JOBS_DONE:     sel = SEL_JOBS_DONE;
        EREG_JOBS_ABORTED:  sel = SEL_JOBS_ABORTED;
        EREG_RAS_DROPPED:   sel = SEL_RAS_DROPPED;
        EREG_TREE_LIMIT:    sel = SEL_TREE_LIMIT;
        EREG_CG_CTRL:       sel = SEL_CG_CTRL;
        EREG_ENT_STATUS:    sel = SEL_ENT_STATUS;
        EREG_ENT_WAITS:     sel = SEL_ENT_WAITS;
        EREG_ENT_TIMEOUT:   sel = SEL_ENT_TIMEOUT;
        EREG_RESEED_PERMS:  sel = SEL_RESEED_PERMS;
        EREG_ENT_REPEAT:    sel = SEL_ENT_REPEAT;
        default:            sel = SEL_NONE;
      endcase
      if ((32'(req_off) >= EREG_CG_GATED) && (32'(req_off) < EREG_CG_GATED + 4 * MAX_CORES) &&
          (req_off[1:0] == 2'b00)) begin
        sel = SEL_CG_GATED;
      end
      if (VERIFY && (32'(req_off) >= EREG_VFY_FAULT_CNT) &&
          (32'(req_off) < EREG_VFY_FAULT_CNT + 4 * MAX_CORES) && (req_off[1:0] == 2'b00)) begin
        sel = SEL_VFY_FAULT_CNT;
      end
      if (VERIFY && (32'(req_off) == EREG_VFY_FAULT_LAST)) begin
        sel = SEL_VFY_FAULT_LAST;
      end
    end
  end

  // Read-only registers: a write answers SLVERR. The slot bits of the context and key stores
  // (SEL_CTX_VALID_*, SEL_KEY_*) are read-only as well, but their writes are ignored with OKAY.
  logic sel_ro;

  always_comb begin
    unique case (sel)
      SEL_DISP_STATUS, SEL_LANE_BUSY, SEL_LANE_SHA256, SEL_LANE_ASSIGNED, SEL_WIN_VALID,
      SEL_WIN_RUNNING, SEL_VFY_FAULT_LAST:
      sel_ro = 1'b1;
      SEL_ENT_STATUS: sel_ro = MASKED_KECCAK;
      default: sel_ro = 1'b0;
    endcase
  end

  logic req_xfer;
  logic wr_xfer;

  assign req_ready_o = !rsp_valid_o;
  assign req_xfer    = req_valid_i && req_ready_o;
  assign wr_xfer     = req_xfer && req_i.write;

  // ---------------------------------------------------------------------------------------------
  // Event counters: a write clears; an event in the clearing cycle counts as the first
  // ---------------------------------------------------------------------------------------------
  logic [         31:0] jobs_in_q;
  logic [         31:0] jobs_done_q;
  logic [         31:0] jobs_aborted_q;
  logic                 clr_jobs_in;
  logic                 clr_jobs_done;
  logic                 clr_jobs_aborted;
  logic [         23:0] ras_dropped_q;
  logic [NumRasSrc-1:0] ras_lost_q;  // sticky: a source lost an event since the last clear
  logic [          4:0] ras_drop_cnt;  // events lost in this cycle
  logic [         24:0] ras_dropped_sum;
  logic                 clr_ras_dropped;
  logic                 job_done;  // a STATUS word that ends its job passed the arbiter

  // JOBS_DONE counts jobs that ended, so that it can be compared with JOBS_IN: an ST_RETRY word
  // sends its job back to the window and is not counted.
  assign job_done         = arb_done_valid_i && (arb_done_status_i != ST_RETRY);

  assign clr_jobs_in      = wr_xfer && (sel == SEL_JOBS_IN);
  assign clr_jobs_done    = wr_xfer && (sel == SEL_JOBS_DONE);
  assign clr_jobs_aborted = wr_xfer && (sel == SEL_JOBS_ABORTED);
  assign clr_ras_dropped  = wr_xfer && (sel == SEL_RAS_DROPPED);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jobs_in_q <= '0;
    end else if (clr_jobs_in) begin
      jobs_in_q <= 32'(disp_job_taken_i);
    end else if (disp_job_taken_i) begin
      jobs_in_q <= jobs_in_q + 32'd1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jobs_done_q <= '0;
    end else if (clr_jobs_done) begin
      jobs_done_q <= 32'(job_done);
    end else if (job_done) begin
      jobs_done_q <= jobs_done_q + 32'd1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jobs_aborted_q <= '0;
    end else if (clr_jobs_aborted) begin
      jobs_aborted_q <= 32'(disp_job_aborted_i);
    end else if (disp_job_aborted_i) begin
      jobs_aborted_q <= jobs_aborted_q + 32'd1;
    end
  end

  always_comb begin
    ras_drop_cnt = '0;
    for (int unsigned k = 0; k < NumRasSrc; k++) begin
      ras_drop_cnt = ras_drop_cnt + 5'(ras_drop_i[k]);
    end
  end

  assign ras_dropped_sum = 25'(ras_dropped_q) + 25'(ras_drop_cnt);

  // Saturating count; a clear keeps the events of its own cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ras_dropped_q <= '0;
      ras_lost_q    <= '0;
    end else if (clr_ras_dropped) begin
      ras_dropped_q <= 24'(ras_drop_cnt);
      ras_lost_q    <= ras_drop_i;
    end else if (ras_drop_cnt != '0) begin
      ras_dropped_q <= ras_dropped_sum[24] ? 24'hFF_FFFF : ras_dropped_sum[23:0];
      ras_lost_q <= ras_lost_q | ras_drop_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Engine copies of REG_INJECT, REG_INJECT_BITS and REG_SCRUB_CTRL
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned RamIdW = $bits(hce_ram_id_e);

  logic [         31:0] wr_mask;
  logic [   RamIdW-1:0] inj_ram_q;
  logic                 inj_arm;
  logic                 inj_dbl_q;
  logic                 inj_silent_q;
  logic [CORE_ID_W-1:0] inj_core_q;
  logic [          7:0] inj_bit_a_q;
  logic [          7:0] inj_bit_b_q;
  logic [         31:0] inject_rd;
  logic [         31:0] inject_bits_rd;
  logic [         31:0] scrub_rd;
  logic                 inj_target_fired;
  logic                 inj_refused;  // counted by the CSR block's copy, not here
  logic                 unused_inj_refused;
  logic [MAX_CORES-1:0] par_fired_all;
  logic [MAX_CORES-1:0] stack_fired_all;
  logic [MAX_CORES-1:0] mid_fired_all;

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      wr_mask[8*b+:8] = {8{req_i.wstrb[b]}};
    end
  end

  assign inj_core_q      = inject_rd[8+:CORE_ID_W];
  assign par_fired_all   = MAX_CORES'(par_inj_fired_i);
  assign stack_fired_all = MAX_CORES'(stack_inj_fired_i);
  assign mid_fired_all   = MAX_CORES'(mid_inj_fired_i);

  // Only the armed target's report clears the arm.
  always_comb begin
    unique case (inj_ram_q)
      RamIdW'(RAM_STATE_BANK): inj_target_fired = par_fired_all[inj_core_q];
      RamIdW'(RAM_CTX):        inj_target_fired = ctx_inj_fired_i;
      RamIdW'(RAM_KEY):        inj_target_fired = key_inj_fired_i;
      RamIdW'(RAM_NODE_STACK): inj_target_fired = stack_fired_all[inj_core_q];
      RamIdW'(RAM_MIDSTATE):   inj_target_fired = mid_fired_all[inj_core_q];
      default:                 inj_target_fired = 1'b0;
    endcase
  end

  hce_inj_regs #(
      .NUM_IDS(NUM_RAM_IDS),
      .SILENT (VERIFY),
      .SHARE1 (MASKED_KECCAK)
  ) u_inj_regs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .wr_inject_i(wr_xfer && (sel == SEL_INJECT)),
      .wr_bits_i  (wr_xfer && (sel == SEL_INJECT_BITS)),
      .wr_scrub_i (wr_xfer && (sel == SEL_SCRUB_CTRL)),
      .wdata_i    (req_i.wdata),
      .wmask_i    (wr_mask),
      .arm_clr_i  (inj_target_fired),
      .allow_i    (inj_allow_i),
      .refused_o  (inj_refused),
      .inject_rd_o(inject_rd),
      .bits_rd_o  (inject_bits_rd),
      .scrub_rd_o (scrub_rd),
      .ram_o      (inj_ram_q),
      .arm_o      (inj_arm),
      .dbl_o      (inj_dbl_q),
      .silent_o   (inj_silent_q),
      .share1_o   (key_inj_share1_o),
      .bit_a_o    (inj_bit_a_q),
      .bit_b_o    (inj_bit_b_q),
      .scrub_o    (scrub_o)
  );

  assign unused_inj_refused = inj_refused;

  always_comb begin
    hce_ecc_inj_t inj;
    inj           = '0;
    inj.dbl       = inj_dbl_q;
    inj.bit_a     = inj_bit_a_q;
    inj.bit_b     = inj_bit_b_q;
    ctx_inj_o     = inj;
    ctx_inj_o.arm = inj_arm && (inj_ram_q == RamIdW'(RAM_CTX));
    key_inj_o     = inj;
    key_inj_o.arm = inj_arm && (inj_ram_q == RamIdW'(RAM_KEY));
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      par_inj_o[c] = inj;
      par_inj_o[c].arm   = inj_arm && (inj_ram_q == RamIdW'(RAM_STATE_BANK)) &&
          (inj_core_q == CORE_ID_W'(c)) && !inj_silent_q;
      // The silent fault (data and parity together) goes to the core's injection path; it
      // reports par_inj_fired as the parity flip does (hce_core).
      sinj_o[c] = inj;
      sinj_o[c].arm = inj_arm && (inj_ram_q == RamIdW'(RAM_STATE_BANK)) &&
          (inj_core_q == CORE_ID_W'(c)) && inj_silent_q;
      mid_inj_o[c] = inj;
      mid_inj_o[c].arm = inj_arm && (inj_ram_q == RamIdW'(RAM_MIDSTATE)) &&
          (inj_core_q == CORE_ID_W'(c));
      stack_inj_o[c] = inj;
      stack_inj_o[c].arm = inj_arm && (inj_ram_q == RamIdW'(RAM_NODE_STACK)) &&
          (inj_core_q == CORE_ID_W'(c));
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Context store: invalidation pulse and slot valid bits
  // ---------------------------------------------------------------------------------------------
  logic                  inval_go;
  logic                  inval_slot_ok;
  logic                  ctx_inval_valid_q;
  logic [CTX_SLOT_W-1:0] ctx_inval_slot_q;
  logic [          63:0] ctx_valid_all;

  assign inval_go = wr_xfer && (sel == SEL_CTX_INVALIDATE) && req_i.wstrb[3] && req_i.wdata[31];
  assign inval_slot_ok = (req_i.wdata[7:0] < 8'(NUM_CONTEXTS));
  assign ctx_valid_all = 64'(ctx_slot_valid_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_inval_valid_q <= 1'b0;
      ctx_inval_slot_q  <= '0;
    end else begin
      ctx_inval_valid_q <= inval_go && inval_slot_ok;
      if (inval_go) begin
        ctx_inval_slot_q <= req_i.wdata[CTX_SLOT_W-1:0];
      end
    end
  end

  assign ctx_inval_valid_o = ctx_inval_valid_q;
  assign ctx_inval_slot_o  = ctx_inval_slot_q;

  // ---------------------------------------------------------------------------------------------
  // Node-stack limit per core: byte c of EREG_TREE_LIMIT (bytes of absent cores read 0)
  // ---------------------------------------------------------------------------------------------
  logic [NUM_CORES-1:0][7:0] tree_limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tree_limit_q <= '0;
    end else if (wr_xfer && (sel == SEL_TREE_LIMIT)) begin
      for (int unsigned c = 0; c < NUM_CORES; c++) begin
        if (req_i.wstrb[c]) begin
          tree_limit_q[c] <= req_i.wdata[8*c+:8];
        end
      end
    end
  end

  assign tree_limit_o = tree_limit_q;

  // ---------------------------------------------------------------------------------------------
  // Idle clock gating: the disable bit and one gated-cycle counter per core (a write clears;
  // a gated cycle in the clearing cycle counts as the first). Counters of absent cores read 0.
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned CgIdxW = $clog2(MAX_CORES);

  logic                       cg_disable_q;
  logic [NUM_CORES-1:0][31:0] cg_gated_q;
  logic [   CgIdxW-1:0]       cg_idx;
  logic [MAX_CORES-1:0][31:0] cg_gated_all;

  assign cg_idx = req_off[2+:CgIdxW] - CgIdxW'(EREG_CG_GATED / 4);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cg_disable_q <= 1'b0;
    end else if (wr_xfer && (sel == SEL_CG_CTRL) && req_i.wstrb[0]) begin
      cg_disable_q <= req_i.wdata[0];
    end
  end

  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_cg_cnt
    logic clr;
    assign clr = wr_xfer && (sel == SEL_CG_GATED) && (cg_idx == CgIdxW'(c));
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cg_gated_q[c] <= '0;
      end else if (clr) begin
        cg_gated_q[c] <= 32'(cl_cg_gated_i[c]);
      end else if (cl_cg_gated_i[c]) begin
        cg_gated_q[c] <= cg_gated_q[c] + 32'd1;
      end
    end
  end

  always_comb begin
    cg_gated_all = '0;
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      cg_gated_all[c] = cg_gated_q[c];
    end
  end

  assign cg_disable_o = cg_disable_q;

  // ---------------------------------------------------------------------------------------------
  // Recomputation (VERIFY): ST_FAULT ends counted on the primary's core (16 bits, saturating,
  // a write clears and keeps the events of its own cycle), and the last pair of lanes. Several
  // channels may report in one cycle: each core adds the reports that name it; the highest
  // channel's pair is kept.
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned FaultIdxW = $clog2(MAX_CORES);

  logic [MAX_CORES-1:0][15:0] vfy_cnt_all;
  logic [         31:0]       vfy_last_rd;
  logic [FaultIdxW-1:0]       vfy_idx;

  assign vfy_idx = req_off[2+:FaultIdxW];

  if (VERIFY) begin : gen_vfy_fault
    logic           [NUM_CORES-1:0][15:0] cnt_q;
    logic                                 last_valid_q;
    hce_vfy_fault_t                       last_q;
    hce_vfy_fault_t                       last_d;
    logic                                 any_fault;

    for (genvar c = 0; c < NUM_CORES; c++) begin : gen_cnt
      logic [$clog2(NUM_CORES+1)-1:0] inc;
      logic [                   16:0] sum;
      logic                           clr;
      always_comb begin
        inc = '0;
        for (int unsigned k = 0; k < NUM_CORES; k++) begin
          inc = inc +
              ($clog2(NUM_CORES + 1))'(vfy_fault_valid_i[k] && (32'(vfy_fault_i[k].prm_core) == c));
        end
      end
      assign clr = wr_xfer && (sel == SEL_VFY_FAULT_CNT) && (32'(vfy_idx) == c);
      assign sum = (clr ? 17'd0 : 17'(cnt_q[c])) + 17'(inc);
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          cnt_q[c] <= '0;
        end else if (clr || (inc != '0)) begin
          cnt_q[c] <= sum[16] ? 16'hFFFF : sum[15:0];
        end
      end
    end

    always_comb begin
      last_d    = last_q;
      any_fault = 1'b0;
      for (int unsigned k = 0; k < NUM_CORES; k++) begin
        if (vfy_fault_valid_i[k]) begin
          last_d    = vfy_fault_i[k];
          any_fault = 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        last_valid_q <= 1'b0;
        last_q       <= '0;
      end else if (any_fault) begin
        last_valid_q <= 1'b1;
        last_q       <= last_d;
      end
    end

    always_comb begin
      vfy_cnt_all = '0;
      for (int unsigned c = 0; c < NUM_CORES; c++) begin
        vfy_cnt_all[c] = cnt_q[c];
      end
    end
    assign vfy_last_rd = {
      last_valid_q,
      23'b0,
      1'b0,
      last_q.cpy_lane,
      2'(last_q.cpy_core),
      1'b0,
      last_q.prm_lane,
      2'(last_q.prm_core)
    };
  end else begin : gen_no_vfy_fault
    logic unused_vfy_fault;
    assign unused_vfy_fault = ^{vfy_fault_valid_i, vfy_fault_i, vfy_idx};
    assign vfy_cnt_all      = '0;
    assign vfy_last_rd      = '0;
  end

  // ---------------------------------------------------------------------------------------------
  // Masked Keccak: ENT_TIMEOUT and RESEED_PERMS (RW), ENT_WAITS and ENT_REPEAT (saturating
  // counters; a write clears, the events of the clearing cycle count as the first), ENT_STATUS
  // (per core c: bit 4c seeded, 4c+1 reseed pending, 4c+2 a masked round or start waiting).
  // ---------------------------------------------------------------------------------------------
  logic [31:0] ent_timeout_q;
  logic [15:0] reseed_perms_q;
  logic [31:0] ent_waits_q;
  logic [31:0] ent_repeat_q;
  logic [31:0] ent_status;

  if (MASKED_KECCAK) begin : gen_ent
    logic [32:0] ent_waits_sum;
    logic [32:0] ent_repeat_sum;

    assign ent_waits_sum  = {1'b0, ent_waits_q} + 33'(ent_wait_cnt_i);
    assign ent_repeat_sum = {1'b0, ent_repeat_q} + 33'(ent_rep_cnt_i);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ent_timeout_q  <= '0;
        reseed_perms_q <= '0;
        ent_waits_q    <= '0;
        ent_repeat_q   <= '0;
      end else begin
        if (wr_xfer && (sel == SEL_ENT_TIMEOUT)) begin
          ent_timeout_q <= (ent_timeout_q & ~wr_mask) | (req_i.wdata & wr_mask);
        end
        if (wr_xfer && (sel == SEL_RESEED_PERMS)) begin
          reseed_perms_q <= (reseed_perms_q & ~wr_mask[15:0]) | (req_i.wdata[15:0] & wr_mask[15:0]);
        end
        if (wr_xfer && (sel == SEL_ENT_WAITS)) begin
          ent_waits_q <= 32'(ent_wait_cnt_i);
        end else if (!ent_waits_sum[32]) begin
          ent_waits_q <= ent_waits_sum[31:0];
        end else begin
          ent_waits_q <= '1;
        end
        if (wr_xfer && (sel == SEL_ENT_REPEAT)) begin
          ent_repeat_q <= 32'(ent_rep_cnt_i);
        end else if (!ent_repeat_sum[32]) begin
          ent_repeat_q <= ent_repeat_sum[31:0];
        end else begin
          ent_repeat_q <= '1;
        end
      end
    end

    always_comb begin
      ent_status = '0;
      for (int unsigned c = 0; c < NUM_CORES; c++) begin
        ent_status[4*c]   = ent_seeded_i[c];
        ent_status[4*c+1] = ent_seeded_i[c] && ent_pending_i[c];
        ent_status[4*c+2] = ent_wait_i[c];
      end
    end
  end else begin : gen_no_ent
    logic unused_ent;
    assign unused_ent = ^{ent_seeded_i, ent_pending_i, ent_wait_i, ent_wait_cnt_i, ent_rep_cnt_i};
    assign ent_timeout_q = '0;
    assign reseed_perms_q = '0;
    assign ent_waits_q = '0;
    assign ent_repeat_q = '0;
    assign ent_status = '0;
  end

  assign ent_timeout_o  = ent_timeout_q;
  assign reseed_perms_o = reseed_perms_q;

  // ---------------------------------------------------------------------------------------------
  // Read data and response
  // ---------------------------------------------------------------------------------------------
  logic             [31:0] rdata;
  hce_disp_status_t        disp_status;

  always_comb begin
    disp_status               = '0;
    disp_status.idle          = disp_idle_i;
    disp_status.issue_pending = disp_issue_pending_i;
    disp_status.bad_job_id    = disp_bad_job_id_i;
    disp_status.win_count     = 5'(disp_win_count_i);
  end

  always_comb begin
    unique case (sel)
      SEL_DISP_STATUS: rdata = disp_status;
      SEL_LANE_BUSY: rdata = 32'(cl_lane_busy_i);
      SEL_LANE_SHA256: rdata = 32'(cl_lane_sha256_i);
      SEL_LANE_ASSIGNED: rdata = 32'(disp_lane_assigned_i);
      SEL_WIN_VALID: rdata = 32'(disp_win_valid_i);
      SEL_WIN_RUNNING: rdata = 32'(disp_win_running_i);
      SEL_JOBS_IN: rdata = jobs_in_q;
      SEL_JOBS_DONE: rdata = jobs_done_q;
      SEL_JOBS_ABORTED: rdata = jobs_aborted_q;
      // Sticky bits 30:24 name the first seven sources one by one; bit 31 is any key-store,
      // node-stack or midstate source.
      SEL_RAS_DROPPED:
      rdata = {|ras_lost_q[NumRasSrc-1:MAX_CORES+3], ras_lost_q[MAX_CORES+2:0], ras_dropped_q};
      SEL_INJECT: rdata = inject_rd;
      SEL_INJECT_BITS: rdata = inject_bits_rd;
      SEL_SCRUB_CTRL: rdata = scrub_rd;
      SEL_CTX_VALID_LO: rdata = ctx_valid_all[31:0];
      SEL_CTX_VALID_HI: rdata = ctx_valid_all[63:32];
      SEL_KEY_STATUS: rdata = 32'(key_slot_valid_i);
      SEL_KEY_PENDING: rdata = 32'(key_slot_pending_i);
      SEL_TREE_LIMIT: rdata = 32'(tree_limit_q);
      SEL_CG_CTRL: rdata = 32'(cg_disable_q);
      SEL_CG_GATED: rdata = cg_gated_all[cg_idx];
      SEL_VFY_FAULT_CNT: rdata = 32'(vfy_cnt_all[vfy_idx]);
      SEL_VFY_FAULT_LAST: rdata = vfy_last_rd;
      SEL_ENT_STATUS: rdata = ent_status;
      SEL_ENT_WAITS: rdata = ent_waits_q;
      SEL_ENT_TIMEOUT: rdata = ent_timeout_q;
      SEL_RESEED_PERMS: rdata = 32'(reseed_perms_q);
      SEL_ENT_REPEAT: rdata = ent_repeat_q;
      default: rdata = '0;
    endcase
  end

  logic         rsp_valid_q;
  hce_csr_rsp_t rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else if (req_xfer || rsp_ready_i) begin
      rsp_valid_q <= req_xfer;
    end
  end

  // Write responses carry no data; reads return the selected register.
  always_ff @(posedge clk_i) begin
    if (req_xfer) begin
      rsp_q.rdata <= req_i.write ? '0 : rdata;
      rsp_q.error <= (sel == SEL_NONE) || (req_i.write && sel_ro) || (inval_go && !inval_slot_ok);
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o       = rsp_q;

endmodule
