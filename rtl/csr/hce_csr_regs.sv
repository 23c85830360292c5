// hce_csr_regs: global, per-queue, interrupt and key-load registers of the CSR block.
// Function : register storage and decode for the offsets in hce_pkg (REG_*, QREG_*) other than
//            the RAS block and the engine-domain window. Writes honour the byte strobes; write
//            to a read-only register is reported (wr_ro_o) and has no effect; write-only
//            registers read as zero. SQ_TAIL and CQ_HEAD writes pulse sq_tail_wr_o /
//            cq_head_wr_o in the cycle the new value is on qcfg_o; CMD writes pulse restart_o /
//            abort_o. QREG_SIZE fields saturate to the legal ring sizes (log2 2..12). Key load:
//            KEY_DATA words collect the key (write-only); KEY_CTRL with commit, or KEY_ZEROIZE
//            with go, stages one operation in the staging register and offers it on key_load_o
//            (a zeroize carries no key bits); the key words are cleared when a load transfers;
//            KEY_DATA writes are ignored while key_csr_lock_i. A commit or go naming a slot at
//            or above NUM_KEYS stages nothing and answers SLVERR (wr_err_o). A key write while
//            an operation is offered is held back (wr_stall_o). Interrupts: INTR_RAW bit q is
//            set by cq_irq_i[q] through the queue's coalescing (count threshold and timer),
//            bit 16 by an enabled ERR_CAUSE pulse (set wins over a write-1-to-clear); irq_cq_o
//            and irq_err_o are INTR_RAW & INTR_MASK, registered. Per-queue counters of
//            completion and error records (write clears); FEATURE and CFG0..3 read the build.
//            VERIFY: QREG_CTRL[2] (queue policy), VERIFY_CTRL and VERIFY_TIMEOUT on vfy_cfg_o;
//            without it QREG_CTRL[2] reads 0 and 0x4A0-0x4BC are unmapped.
// Latency  : reads combinational from flops (registered by the front end); writes at the edge.
// Handshake: register port applies a write when wr_valid_i, hit, not read-only, not stalled;
//            key_load valid/ready, payload held until the transfer.
module hce_csr_regs
  import hce_pkg::*;
#(
    parameter int unsigned NUM_QUEUES         = 8,
    parameter int unsigned NUM_CORES          = 4,
    parameter int unsigned NUM_CONTEXTS       = 64,
    parameter int unsigned NUM_KEYS           = 16,
    parameter int unsigned AXI_DATA_W         = 128,
    parameter int unsigned RD_OUTSTANDING     = 16,
    parameter int unsigned RD_BUF_BYTES       = 4096,
    parameter int unsigned WR_OUTSTANDING     = 8,
    parameter int unsigned PREFETCH_PER_QUEUE = 4,
    parameter int unsigned TREE_STACK_ENTRIES = 64,
    parameter int unsigned DISPATCH_WINDOW    = 16,

    parameter int unsigned SHA2_ROUNDS_PER_CYCLE = 1,  // SHA-2 rounds per round cycle, 1 or 2
    parameter bit          VERIFY                = 0,  // recomputation registers
    parameter bit          INLINE_EN             = 0,  // AXI4-Stream inline path built
    parameter bit          MASKED_KECCAK         = 0   // masked Keccak option (FEAT_MASKED)
) (
    input  logic                            clk_i,                         // aclk
    input  logic                            rst_ni,                        // reset
    // Register port
    input  logic                            wr_valid_i,                    // write offered
    input  logic          [ CSR_ADDR_W-1:0] wr_addr_i,                     // address
    input  logic          [           31:0] wr_data_i,                     // data
    input  logic          [            3:0] wr_strb_i,                     // strobes
    output logic                            wr_hit_o,                      // mapped here
    output logic                            wr_ro_o,                       // read-only
    output logic                            wr_stall_o,                    // hold back
    output logic                            wr_err_o,                      // SLVERR
    input  logic          [ CSR_ADDR_W-1:0] rd_addr_i,                     // address
    output logic                            rd_hit_o,                      // mapped here
    output logic          [           31:0] rd_data_o,                     // data
    // Queue manager
    output hce_qcfg_t                       qcfg_o          [NUM_QUEUES],  // queue config
    output logic          [ NUM_QUEUES-1:0] sq_tail_wr_o,                  // doorbell
    output logic          [ NUM_QUEUES-1:0] cq_head_wr_o,                  // CQ head write
    output logic          [ NUM_QUEUES-1:0] restart_o,                     // restart
    output logic          [ NUM_QUEUES-1:0] abort_o,                       // abort
    output logic                            eng_enable_o,                  // engine enable
    output hce_vfy_cfg_t                    vfy_cfg_o,                     // VERIFY_CTRL, _TIMEOUT
    input  logic          [ RING_IDX_W-1:0] sq_head_i       [NUM_QUEUES],  // SQ heads
    input  logic          [ NUM_QUEUES-1:0] halted_i,                      // halted
    input  logic          [            7:0] inflight_i      [NUM_QUEUES],  // jobs in flight
    input  logic                            idle_i,                        // engine idle
    // Completion writer
    input  logic          [ RING_IDX_W-1:0] cq_tail_i       [NUM_QUEUES],  // CQ tails
    input  logic          [ NUM_QUEUES-1:0] cq_irq_i,                      // CQ interrupt
    input  logic          [ERR_CAUSE_W-1:0] err_cause_i,                   // error causes
    input  logic                            cpl_done_valid_i,              // record written
    input  logic          [      QID_W-1:0] cpl_done_queue_i,              // its queue
    input  logic                            cpl_err_valid_i,               // non-OK record
    input  logic          [      QID_W-1:0] cpl_err_queue_i,               // its queue
    // Key load
    output logic                            key_load_valid_o,              // key offered
    input  logic                            key_load_ready_i,              // key taken
    output hce_key_load_t                   key_load_o,                    // key
    input  logic                            key_csr_lock_i,                // KEY_CSR_LOCK
    // Interrupts
    output logic          [ NUM_QUEUES-1:0] irq_cq_o,                      // per CQ
    output logic                            irq_err_o                      // error
);

  localparam int unsigned QW = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1;
  localparam int unsigned KEY_WORDS = KEY_W / 32;
  localparam int unsigned INTR_ERR_BIT = 16;
  localparam int unsigned HI_W = ADDR_W - 32;  // address bits held in the *_HI registers
  // REG_FEATURE: the package's functions and the build's options.
  localparam logic [31:0] BUILD_FEATURES = HCE_FEATURES |
      ((SHA2_ROUNDS_PER_CYCLE == 2) ? (32'd1 << FEAT_SHA2_2R) : 32'd0) |
      (INLINE_EN ? (32'd1 << FEAT_INLINE) : 32'd0) |
      (MASKED_KECCAK ? (32'd1 << FEAT_MASKED) : 32'd0);

  typedef logic [CSR_ADDR_W-1:0] addr_t;

  // Decoded access
  typedef struct packed {
    logic          hit;
    logic          ro;
    logic          is_queue;
    logic [QW-1:0] queue;
    addr_t         offset;    // register offset: global offset, or offset inside the queue block
  } dec_t;

  dec_t                                   wr_dec;
  dec_t                                   rd_dec;
  logic                                   wr_apply;
  logic [           31:0]                 wr_mask;
  // Global registers
  logic                                   ctrl_en_q;
  logic [           31:0]                 intr_raw_q;
  logic [           31:0]                 intr_raw_d;
  logic [           31:0]                 intr_mask_q;
  logic [           31:0]                 intr_bits;  // implemented interrupt bits
  logic [ NUM_QUEUES-1:0]                 irq_cq_q;
  logic                                   irq_err_q;
  logic [ERR_CAUSE_W-1:0]                 err_cause_q;
  logic [ERR_CAUSE_W-1:0]                 err_cause_en_q;
  logic [ NUM_QUEUES-1:0]                 cq_raise;  // coalesced CQ interrupt events
  // Per-queue coalescing and counters
  logic [ NUM_QUEUES-1:0][           7:0] coal_thr_q;
  logic [ NUM_QUEUES-1:0][          15:0] coal_tmr_cfg_q;
  logic [ NUM_QUEUES-1:0][          31:0] cpl_cnt_q;
  logic [ NUM_QUEUES-1:0][          31:0] err_cnt_q;
  // Per-queue registers
  logic [ NUM_QUEUES-1:0][          31:0] sq_base_lo_q;
  logic [ NUM_QUEUES-1:0][      HI_W-1:0] sq_base_hi_q;
  logic [ NUM_QUEUES-1:0][          31:0] cq_base_lo_q;
  logic [ NUM_QUEUES-1:0][      HI_W-1:0] cq_base_hi_q;
  logic [ NUM_QUEUES-1:0][           3:0] sq_log2_q;
  logic [ NUM_QUEUES-1:0][           3:0] cq_log2_q;
  logic [ NUM_QUEUES-1:0][RING_IDX_W-1:0] sq_tail_q;
  logic [ NUM_QUEUES-1:0][RING_IDX_W-1:0] cq_head_q;
  logic [ NUM_QUEUES-1:0]                 q_en_q;
  logic [ NUM_QUEUES-1:0]                 q_halt_pol_q;
  logic [ NUM_QUEUES-1:0][           7:0] q_weight_q;
  logic [ NUM_QUEUES-1:0]                 sq_tail_wr_q;
  logic [ NUM_QUEUES-1:0]                 cq_head_wr_q;
  logic [ NUM_QUEUES-1:0]                 restart_q;
  logic [ NUM_QUEUES-1:0]                 abort_q;
  // Key load
  logic [  KEY_WORDS-1:0][          31:0] key_data_q;
  logic                                   key_valid_q;
  logic                                   key_zeroize_q;
  logic [   KEY_ID_W-1:0]                 key_slot_q;
  logic [KEY_BYTES_W-1:0]                 key_len_q;
  logic [            7:0]                 key_policy_q;
  logic                                   key_fire;
  logic                                   wr_key_data;
  logic                                   wr_key_ctrl;
  logic                                   wr_key_zeroize;
  logic                                   key_commit;
  logic                                   key_zero_go;
  logic                                   key_slot_ok;

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [31:0] mask);
    return (old & ~mask) | (data & mask);
  endfunction

  // Ring size field: saturate to RING_LOG2_MIN..RING_LOG2_MAX.
  function automatic logic [3:0] clamp_log2(logic [3:0] value);
    if (value < 4'(RING_LOG2_MIN)) return 4'(RING_LOG2_MIN);
    if (value > 4'(RING_LOG2_MAX)) return 4'(RING_LOG2_MAX);
    return value;
  endfunction

  function automatic dec_t decode(addr_t addr_in);
    dec_t  d;
    addr_t a;
    addr_t qoff;
    a        = {addr_in[CSR_ADDR_W-1:2], 2'b00};
    qoff     = a - addr_t'(QREG_BASE);
    d        = '0;
    d.offset = a;
    if ((a >= addr_t'(QREG_BASE)) && (a < addr_t'(QREG_BASE + NUM_QUEUES * QREG_STRIDE))) begin
      d.is_queue = 1'b1;
      d.queue    = QW'(qoff >> $clog2(QREG_STRIDE));
      d.offset   = qoff & addr_t'(QREG_STRIDE - 1);
      unique case (int'(d.offset))
        QREG_SQ_BASE_LO, QREG_SQ_BASE_HI, QREG_CQ_BASE_LO, QREG_CQ_BASE_HI, QREG_SIZE,
        QREG_SQ_TAIL, QREG_CQ_HEAD, QREG_CTRL, QREG_CMD, QREG_IRQ_COAL, QREG_CPL_CNT,
        QREG_ERR_CNT:
        d.hit = 1'b1;
        QREG_SQ_HEAD, QREG_CQ_TAIL, QREG_STATUS: begin
          d.hit = 1'b1;
          d.ro  = 1'b1;
        end
        default: d.hit = 1'b0;
      endcase
    end else if ((a >= addr_t'(REG_KEY_DATA_BASE)) && (a <= addr_t'(REG_KEY_ZEROIZE))) begin
      d.hit = 1'b1;
    end else if (VERIFY && (a >= addr_t'(REG_VERIFY_CTRL)) &&
                 (a < addr_t'(REG_VERIFY_CTRL + 'h20))) begin
      d.hit = 1'b1;
      d.ro  = (a != addr_t'(REG_VERIFY_CTRL)) && (a != addr_t'(REG_VERIFY_TIMEOUT));
    end else begin
      unique case (int'(a))
        REG_CTRL, REG_INTR_RAW, REG_INTR_MASK, REG_ERR_CAUSE, REG_ERR_CAUSE_EN: d.hit = 1'b1;
        REG_ID, REG_VERSION, REG_CFG0, REG_CFG1, REG_CFG2, REG_CFG3, REG_FEATURE, REG_STATUS,
        REG_INTR_STATUS: begin
          d.hit = 1'b1;
          d.ro  = 1'b1;
        end
        default: d.hit = 1'b0;
      endcase
    end
    return d;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Write decode
  // ---------------------------------------------------------------------------------------------
  assign wr_dec = decode(wr_addr_i);
  assign wr_hit_o = wr_dec.hit;
  assign wr_ro_o = wr_dec.ro;
  assign wr_key_data = !wr_dec.is_queue && (wr_dec.offset >= addr_t'(REG_KEY_DATA_BASE)) &&
                       (wr_dec.offset < addr_t'(REG_KEY_CTRL));
  assign wr_key_ctrl = !wr_dec.is_queue && (wr_dec.offset == addr_t'(REG_KEY_CTRL));
  assign wr_key_zeroize = !wr_dec.is_queue && (wr_dec.offset == addr_t'(REG_KEY_ZEROIZE));
  assign wr_stall_o = wr_valid_i && key_valid_q && (wr_key_data || wr_key_ctrl || wr_key_zeroize);
  assign wr_apply = wr_valid_i && wr_dec.hit && !wr_dec.ro && !wr_stall_o;
  // A commit or go of a slot the build does not have stages nothing and answers SLVERR.
  assign key_slot_ok = (wr_data_i[7:0] < 8'(NUM_KEYS));
  assign key_commit = wr_apply && wr_key_ctrl && wr_strb_i[3] && wr_data_i[31] && key_slot_ok;
  assign key_zero_go = wr_apply && wr_key_zeroize && wr_strb_i[3] && wr_data_i[31] && key_slot_ok;
  assign wr_err_o = wr_apply && (wr_key_ctrl || wr_key_zeroize) && wr_strb_i[3] &&
      wr_data_i[31] && !key_slot_ok;

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      wr_mask[8*b+:8] = {8{wr_strb_i[b]}};
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Global registers and interrupts
  // ---------------------------------------------------------------------------------------------
  assign intr_bits = (32'(1) << INTR_ERR_BIT) | 32'((64'(1) << NUM_QUEUES) - 1);

  always_comb begin
    intr_raw_d = intr_raw_q;
    if (wr_apply && !wr_dec.is_queue && (wr_dec.offset == addr_t'(REG_INTR_RAW))) begin
      intr_raw_d = intr_raw_q & ~(wr_data_i & wr_mask);
    end
    intr_raw_d = intr_raw_d | 32'(cq_raise) |
        (32'(|(err_cause_i & err_cause_en_q)) << INTR_ERR_BIT);
    intr_raw_d = intr_raw_d & intr_bits;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_en_q   <= 1'b0;
      intr_raw_q  <= '0;
      intr_mask_q <= '0;
      irq_cq_q    <= '0;
      irq_err_q   <= 1'b0;
      err_cause_q    <= '0;
      err_cause_en_q <= '1;
    end else begin
      // A cause event wins over a write-1-to-clear in the same cycle.
      err_cause_q <= err_cause_q | err_cause_i;
      if (wr_apply && !wr_dec.is_queue && (wr_dec.offset == addr_t'(REG_ERR_CAUSE))) begin
        err_cause_q <= (err_cause_q & ~ERR_CAUSE_W'(wr_data_i & wr_mask)) | err_cause_i;
      end
      if (wr_apply && !wr_dec.is_queue && (wr_dec.offset == addr_t'(REG_ERR_CAUSE_EN))) begin
        err_cause_en_q <= ERR_CAUSE_W'(merge(32'(err_cause_en_q), wr_data_i, wr_mask));
      end
      intr_raw_q <= intr_raw_d;
      irq_cq_q   <= NUM_QUEUES'(intr_raw_q & intr_mask_q);
      irq_err_q  <= intr_raw_q[INTR_ERR_BIT] & intr_mask_q[INTR_ERR_BIT];
      if (wr_apply && !wr_dec.is_queue && (wr_dec.offset == addr_t'(REG_CTRL))) begin
        ctrl_en_q <= wr_strb_i[0] ? wr_data_i[0] : ctrl_en_q;
      end
      if (wr_apply && !wr_dec.is_queue && (wr_dec.offset == addr_t'(REG_INTR_MASK))) begin
        intr_mask_q <= merge(intr_mask_q, wr_data_i, wr_mask) & intr_bits;
      end
    end
  end

  assign eng_enable_o = ctrl_en_q;

  logic         [NUM_QUEUES-1:0] q_vfy_q;  // QREG_CTRL[2] VERIFY policy (0 without the option)
  hce_vfy_cfg_t                  vfy_cfg_q;  // VERIFY_CTRL, VERIFY_TIMEOUT
  logic                          vfy_reg;  // write to 0x4A0-0x4BC

  // Recomputation placement: quasi-static, stamped into each job at its decode (hce_qm), so a
  // write applies to jobs decoded after it. Without VERIFY the registers are constant zero.
  assign vfy_reg = !wr_dec.is_queue && (wr_dec.offset >= addr_t'(REG_VERIFY_CTRL)) &&
                   (wr_dec.offset < addr_t'(REG_VERIFY_CTRL + 'h20));

  if (VERIFY) begin : gen_vfy_regs
    logic [31:0] vfy_ctrl_new;
    logic [31:0] vfy_tmo_new;
    assign vfy_ctrl_new = merge({22'b0, vfy_cfg_q.core, 7'b0, vfy_cfg_q.mode}, wr_data_i, wr_mask);
    assign vfy_tmo_new  = merge({8'b0, vfy_cfg_q.tmo}, wr_data_i, wr_mask);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        vfy_cfg_q <= '{mode: VFY_DYNAMIC, core: '0, tmo: VFY_TMO_W'(VFY_TMO_RESET)};
      end else if (wr_apply && vfy_reg) begin
        if (wr_dec.offset == addr_t'(REG_VERIFY_CTRL)) begin
          vfy_cfg_q.mode <= hce_vfy_mode_e'(vfy_ctrl_new[0]);
          vfy_cfg_q.core <= CORE_ID_W'(vfy_ctrl_new[9:8]);
        end
        if (wr_dec.offset == addr_t'(REG_VERIFY_TIMEOUT)) begin
          vfy_cfg_q.tmo <= vfy_tmo_new[VFY_TMO_W-1:0];
        end
      end
    end
  end else begin : gen_no_vfy_regs
    logic unused_vfy_reg;
    assign vfy_cfg_q      = '0;
    assign unused_vfy_reg = vfy_reg;
  end

  assign vfy_cfg_o = vfy_cfg_q;
  assign irq_cq_o  = irq_cq_q;
  assign irq_err_o = irq_err_q;

  // ---------------------------------------------------------------------------------------------
  // Per-queue registers
  // ---------------------------------------------------------------------------------------------
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : gen_queue
    logic        wr_q;
    logic [31:0] size_new;
    logic [31:0] ctrl_new;
    logic [31:0] coal_new;
    logic [ 7:0] coal_pend_q;  // completions with the irq flag not yet signalled
    logic [15:0] coal_tmr_q;  // cycles left until the timer raises; 0 = not running
    logic        coal_on;
    logic        coal_wr;
    logic        raise_cnt;
    logic        raise_tmr;
    logic        cpl_inc;
    logic        err_inc;
    assign wr_q = wr_apply && wr_dec.is_queue && (wr_dec.queue == QW'(q));
    assign coal_new = merge({coal_tmr_cfg_q[q], 8'b0, coal_thr_q[q]}, wr_data_i, wr_mask);
    assign coal_wr = wr_q && (wr_dec.offset == addr_t'(QREG_IRQ_COAL));

    // Coalescing: threshold 0 or 1 passes every CQ interrupt event straight on.
    assign coal_on = (coal_thr_q[q] > 8'd1);
    assign raise_cnt = cq_irq_i[q] && (!coal_on || ((coal_pend_q + 8'd1) >= coal_thr_q[q]));
    assign raise_tmr = coal_on && (coal_pend_q != '0) && (coal_tmr_q == 16'd1);
    assign cq_raise[q] = raise_cnt || raise_tmr;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        coal_thr_q[q]     <= '0;
        coal_tmr_cfg_q[q] <= '0;
        coal_pend_q       <= '0;
        coal_tmr_q        <= '0;
      end else if (coal_wr) begin
        coal_thr_q[q]     <= coal_new[7:0];
        coal_tmr_cfg_q[q] <= coal_new[31:16];
        coal_pend_q       <= '0;
        coal_tmr_q        <= '0;
      end else if (cq_raise[q]) begin
        coal_pend_q <= '0;
        coal_tmr_q  <= '0;
      end else if (cq_irq_i[q]) begin
        coal_pend_q <= coal_pend_q + 8'd1;
        if (coal_pend_q == '0) begin
          coal_tmr_q <= coal_tmr_cfg_q[q];
        end else if (coal_tmr_q > 16'd1) begin
          coal_tmr_q <= coal_tmr_q - 16'd1;  // the timer runs on through later completions
        end
      end else if (coal_tmr_q > 16'd1) begin
        coal_tmr_q <= coal_tmr_q - 16'd1;
      end
    end

    // Completion and error counters; a clearing write keeps the event of its own cycle.
    assign cpl_inc = cpl_done_valid_i && (cpl_done_queue_i == QID_W'(q));
    assign err_inc = cpl_err_valid_i && (cpl_err_queue_i == QID_W'(q));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cpl_cnt_q[q] <= '0;
        err_cnt_q[q] <= '0;
      end else begin
        if (wr_q && (wr_dec.offset == addr_t'(QREG_CPL_CNT))) begin
          cpl_cnt_q[q] <= 32'(cpl_inc);
        end else if (cpl_inc) begin
          cpl_cnt_q[q] <= cpl_cnt_q[q] + 32'd1;
        end
        if (wr_q && (wr_dec.offset == addr_t'(QREG_ERR_CNT))) begin
          err_cnt_q[q] <= 32'(err_inc);
        end else if (err_inc) begin
          err_cnt_q[q] <= err_cnt_q[q] + 32'd1;
        end
      end
    end
    assign size_new = merge({20'b0, cq_log2_q[q], 4'b0, sq_log2_q[q]}, wr_data_i, wr_mask);
    assign ctrl_new = merge(
        {16'b0, q_weight_q[q], 5'b0, q_vfy_q[q], q_halt_pol_q[q], q_en_q[q]}, wr_data_i, wr_mask
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sq_base_lo_q[q] <= '0;
        sq_base_hi_q[q] <= '0;
        cq_base_lo_q[q] <= '0;
        cq_base_hi_q[q] <= '0;
        sq_log2_q[q]    <= 4'(RING_LOG2_MIN);
        cq_log2_q[q]    <= 4'(RING_LOG2_MIN);
        sq_tail_q[q]    <= '0;
        cq_head_q[q]    <= '0;
        q_en_q[q]       <= 1'b0;
        q_halt_pol_q[q] <= 1'b0;
        q_vfy_q[q]      <= 1'b0;
        q_weight_q[q]   <= 8'd1;
        sq_tail_wr_q[q] <= 1'b0;
        cq_head_wr_q[q] <= 1'b0;
        restart_q[q]    <= 1'b0;
        abort_q[q]      <= 1'b0;
      end else begin
        sq_tail_wr_q[q] <= wr_q && (wr_dec.offset == addr_t'(QREG_SQ_TAIL));
        cq_head_wr_q[q] <= wr_q && (wr_dec.offset == addr_t'(QREG_CQ_HEAD));
        restart_q[q]    <= wr_q && (wr_dec.offset == addr_t'(QREG_CMD)) && wr_strb_i[0] &&
                           wr_data_i[0];
        abort_q[q] <= wr_q && (wr_dec.offset == addr_t'(QREG_CMD)) && wr_strb_i[0] && wr_data_i[1];
        if (wr_q) begin
          unique case (int'(wr_dec.offset))
            QREG_SQ_BASE_LO:
            sq_base_lo_q[q] <= merge(sq_base_lo_q[q], wr_data_i, wr_mask) & 32'hFFFF_FFC0;
            QREG_SQ_BASE_HI:
            sq_base_hi_q[q] <= HI_W'(merge(32'(sq_base_hi_q[q]), wr_data_i, wr_mask));
            QREG_CQ_BASE_LO:
            cq_base_lo_q[q] <= merge(cq_base_lo_q[q], wr_data_i, wr_mask) & 32'hFFFF_FFF0;
            QREG_CQ_BASE_HI:
            cq_base_hi_q[q] <= HI_W'(merge(32'(cq_base_hi_q[q]), wr_data_i, wr_mask));
            QREG_SIZE: begin
              sq_log2_q[q] <= clamp_log2(size_new[3:0]);
              cq_log2_q[q] <= clamp_log2(size_new[11:8]);
            end
            QREG_SQ_TAIL: sq_tail_q[q] <= RING_IDX_W'(merge(32'(sq_tail_q[q]), wr_data_i, wr_mask));
            QREG_CQ_HEAD: cq_head_q[q] <= RING_IDX_W'(merge(32'(cq_head_q[q]), wr_data_i, wr_mask));
            QREG_CTRL: begin
              q_en_q[q]       <= ctrl_new[0];
              q_halt_pol_q[q] <= ctrl_new[1];
              q_vfy_q[q]      <= VERIFY && ctrl_new[2];
              q_weight_q[q]   <= ctrl_new[15:8];
            end
            default: ;
          endcase
        end
      end
    end

    always_comb begin
      qcfg_o[q]             = '0;
      qcfg_o[q].sq_base     = {sq_base_hi_q[q], sq_base_lo_q[q]};
      qcfg_o[q].cq_base     = {cq_base_hi_q[q], cq_base_lo_q[q]};
      qcfg_o[q].sq_log2     = sq_log2_q[q];
      qcfg_o[q].cq_log2     = cq_log2_q[q];
      qcfg_o[q].enable      = q_en_q[q];
      qcfg_o[q].halt_policy = q_halt_pol_q[q];
      qcfg_o[q].weight      = q_weight_q[q];
      qcfg_o[q].sq_tail     = sq_tail_q[q];
      qcfg_o[q].cq_head     = cq_head_q[q];
      qcfg_o[q].verify      = q_vfy_q[q];
    end
  end

  assign sq_tail_wr_o = sq_tail_wr_q;
  assign cq_head_wr_o = cq_head_wr_q;
  assign restart_o    = restart_q;
  assign abort_o      = abort_q;

  // ---------------------------------------------------------------------------------------------
  // Key load and zeroize: one staging register; collect, commit or go, clear after a load
  // transfers. The key words stay collected across a zeroize (it carries no key bits), so a
  // zeroize between KEY_DATA writes and their commit does not lose them.
  // ---------------------------------------------------------------------------------------------
  assign key_fire     = key_valid_q && key_load_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_valid_q   <= 1'b0;
      key_zeroize_q <= 1'b0;
      key_data_q    <= '0;
      key_slot_q    <= '0;
      key_len_q     <= '0;
      key_policy_q  <= '0;
    end else begin
      if (key_fire) begin
        key_valid_q <= 1'b0;
        if (!key_zeroize_q) begin
          key_data_q <= '0;
        end
      end else if (wr_apply && wr_key_data && !key_csr_lock_i) begin
        key_data_q[wr_dec.offset[5:2]] <= merge(key_data_q[wr_dec.offset[5:2]], wr_data_i, wr_mask);
      end
      if (key_commit || key_zero_go) begin
        key_valid_q   <= 1'b1;
        key_zeroize_q <= key_zero_go;
        key_slot_q    <= wr_data_i[7:0];
        key_len_q     <= key_zero_go ? '0 : wr_data_i[14:8];
        key_policy_q  <= key_zero_go ? '0 : wr_data_i[23:16];
      end
    end
  end

  always_comb begin
    key_load_o         = '0;
    key_load_o.zeroize = key_zeroize_q;
    key_load_o.slot    = key_slot_q;
    key_load_o.len     = key_len_q;
    key_load_o.policy  = key_policy_q;
    key_load_o.key     = key_zeroize_q ? '0 : key_data_q;
  end

  assign key_load_valid_o = key_valid_q;

  // ---------------------------------------------------------------------------------------------
  // Read mux
  // ---------------------------------------------------------------------------------------------
  assign rd_dec = decode(rd_addr_i);
  assign rd_hit_o = rd_dec.hit;

  always_comb begin
    logic [        QW-1:0] q;
    logic [RING_IDX_W-1:0] sq_mask;
    q         = rd_dec.queue;
    sq_mask   = RING_IDX_W'((1 << sq_log2_q[q]) - 1);
    rd_data_o = '0;
    if (rd_dec.is_queue) begin
      unique case (int'(rd_dec.offset))
        QREG_SQ_BASE_LO: rd_data_o = sq_base_lo_q[q];
        QREG_SQ_BASE_HI: rd_data_o = 32'(sq_base_hi_q[q]);
        QREG_CQ_BASE_LO: rd_data_o = cq_base_lo_q[q];
        QREG_CQ_BASE_HI: rd_data_o = 32'(cq_base_hi_q[q]);
        QREG_SIZE:       rd_data_o = {20'b0, cq_log2_q[q], 4'b0, sq_log2_q[q]};
        QREG_SQ_TAIL:    rd_data_o = 32'(sq_tail_q[q]);
        QREG_SQ_HEAD:    rd_data_o = 32'(sq_head_i[q]);
        QREG_CQ_HEAD:    rd_data_o = 32'(cq_head_q[q]);
        QREG_CQ_TAIL:    rd_data_o = 32'(cq_tail_i[q]);
        QREG_CTRL: begin
          rd_data_o = {16'b0, q_weight_q[q], 5'b0, q_vfy_q[q], q_halt_pol_q[q], q_en_q[q]};
        end
        QREG_IRQ_COAL:   rd_data_o = {coal_tmr_cfg_q[q], 8'b0, coal_thr_q[q]};
        QREG_CPL_CNT:    rd_data_o = cpl_cnt_q[q];
        QREG_ERR_CNT:    rd_data_o = err_cnt_q[q];
        QREG_STATUS: begin
          rd_data_o = {
            16'b0,
            inflight_i[q],
            6'b0,
            (inflight_i[q] == '0) && ((sq_tail_q[q] & sq_mask) == sq_head_i[q]),
            halted_i[q]
          };
        end
        default:         rd_data_o = '0;
      endcase
    end else begin
      unique case (int'(rd_dec.offset))
        REG_ID: rd_data_o = HCE_ID_VALUE;
        REG_VERSION: rd_data_o = HCE_VERSION_VALUE;
        REG_CFG0: rd_data_o = {8'(NUM_KEYS), 8'(NUM_CONTEXTS), 8'(NUM_QUEUES), 8'(NUM_CORES)};
        REG_CFG1: begin
          rd_data_o = {
            8'(PREFETCH_PER_QUEUE), 8'(WR_OUTSTANDING), 8'(RD_OUTSTANDING), 8'(AXI_DATA_W / 8)
          };
        end
        REG_CFG2: begin
          rd_data_o = {8'(DISPATCH_WINDOW), 8'(TREE_STACK_ENTRIES), 16'(RD_BUF_BYTES)};
        end
        REG_CFG3: rd_data_o = {16'b0, 8'(ADDR_W), 8'(AXI_ID_W)};
        REG_FEATURE: rd_data_o = BUILD_FEATURES;
        REG_ERR_CAUSE: rd_data_o = 32'(err_cause_q);
        REG_VERIFY_CTRL: rd_data_o = {22'b0, vfy_cfg_q.core, 7'b0, vfy_cfg_q.mode};
        REG_VERIFY_TIMEOUT: rd_data_o = {8'b0, vfy_cfg_q.tmo};
        REG_ERR_CAUSE_EN: rd_data_o = 32'(err_cause_en_q);
        REG_CTRL: rd_data_o = {31'b0, ctrl_en_q};
        REG_STATUS: rd_data_o = {31'b0, idle_i};
        REG_INTR_RAW: rd_data_o = intr_raw_q;
        REG_INTR_MASK: rd_data_o = intr_mask_q;
        REG_INTR_STATUS: rd_data_o = intr_raw_q & intr_mask_q;
        default: rd_data_o = '0;  // key registers are write-only and read as zero
      endcase
    end
  end

endmodule
