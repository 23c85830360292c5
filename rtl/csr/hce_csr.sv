// hce_csr: CSR block (aclk). AXI4-Lite 32-bit subordinate with the register map of hce_pkg.
// Function : hce_csr_axil (front end: skid buffers, B/R registers, forwarding of engine-domain
//            offsets over csr_req/csr_rsp), hce_csr_regs (global, per-queue, interrupt and
//            key-load registers), hce_ras (error log, ECC counters, injection, scrub
//            control, instantiated here) and, with INLINE_EN, hce_csr_inl (inline stream
//            profiles and global registers). Responses: SLVERR for an unmapped offset (read data
//            zero) and for a write to a read-only register (no effect); write-only registers
//            read as zero with OKAY; a key commit or zeroize of a slot at or above NUM_KEYS
//            answers SLVERR. Forwarded: REG_KEY_STATUS..REG_CTX_VALID_HI and every
//            offset >= ENG_REG_BASE; their response comes from the engine domain. INJECT,
//            INJECT_BITS and SCRUB_CTRL are held on both sides (written over the crossing too;
//            one refused by the locks of hce_ras crosses with no byte strobes).
//            The AXI4-Lite front end is reset by port_rst_ni (aresetn only), the registers by
//            rst_ni: an access open at an engine-domain reset completes (SLVERR); the front end
//            sees that reset through rst_ack_i (the port guard's acknowledge, after whose edge
//            rst_ni asserts) and a synchronizer, never through rst_ni's asynchronous edge.
// Latency  : local read and write 2 cycles from the address (and data) handshake to R / B;
//            one read and one write per cycle sustained.
// Handshake: AXI4-Lite; csr_req, key_load and ras_evt valid/ready; err_rec and ras_evt always
//            ready; QM and CSR pulses single-cycle.
module hce_csr
  import hce_pkg::*;
  import hce_inline_pkg::*;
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
    parameter bit          INLINE_EN             = 0,  // inline stream registers (hce_csr_inl)
    parameter bit          MASKED_KECCAK         = 0   // masked Keccak option (FEAT_MASKED)
) (
    input  logic                               clk_i,                              // aclk
    input  logic                               rst_ni,                             // reset
    input  logic                               port_rst_ni,                        // aresetn only
    input  logic                               rst_ack_i,                          // eng. reset ack
    // AXI4-Lite subordinate
    input  logic                               s_axil_awvalid_i,                   // AW valid
    output logic                               s_axil_awready_o,                   // AW ready
    input  logic            [  CSR_ADDR_W-1:0] s_axil_awaddr_i,                    // AW address
    input  logic            [             2:0] s_axil_awprot_i,                    // AW protection
    input  logic                               s_axil_wvalid_i,                    // W valid
    output logic                               s_axil_wready_o,                    // W ready
    input  logic            [            31:0] s_axil_wdata_i,                     // W data
    input  logic            [             3:0] s_axil_wstrb_i,                     // W strobes
    output logic                               s_axil_bvalid_o,                    // B valid
    input  logic                               s_axil_bready_i,                    // B ready
    output logic            [             1:0] s_axil_bresp_o,                     // B response
    input  logic                               s_axil_arvalid_i,                   // AR valid
    output logic                               s_axil_arready_o,                   // AR ready
    input  logic            [  CSR_ADDR_W-1:0] s_axil_araddr_i,                    // AR address
    input  logic            [             2:0] s_axil_arprot_i,                    // AR protection
    output logic                               s_axil_rvalid_o,                    // R valid
    input  logic                               s_axil_rready_i,                    // R ready
    output logic            [            31:0] s_axil_rdata_o,                     // R data
    output logic            [             1:0] s_axil_rresp_o,                     // R response
    // Queue manager
    output hce_qcfg_t                          qcfg_o               [NUM_QUEUES],  // queue config
    output logic            [  NUM_QUEUES-1:0] sq_tail_wr_o,                       // doorbell
    output logic            [  NUM_QUEUES-1:0] cq_head_wr_o,                       // CQ head
    output logic            [  NUM_QUEUES-1:0] restart_o,                          // restart
    output logic            [  NUM_QUEUES-1:0] abort_o,                            // abort
    output logic                               eng_enable_o,                       // enable
    output hce_vfy_cfg_t                       vfy_cfg_o,                          // VERIFY_*
    input  logic            [  RING_IDX_W-1:0] sq_head_i            [NUM_QUEUES],  // SQ heads
    input  logic            [  NUM_QUEUES-1:0] halted_i,                           // halted
    input  logic            [             7:0] inflight_i           [NUM_QUEUES],  // in flight
    input  logic                               idle_i,                             // idle
    // Completion writer
    input  logic            [  RING_IDX_W-1:0] cq_tail_i            [NUM_QUEUES],  // CQ tails
    input  logic            [  NUM_QUEUES-1:0] cq_irq_i,                           // CQ irq
    input  logic                               cpl_done_valid_i,                   // record written
    input  logic            [       QID_W-1:0] cpl_done_queue_i,                   // its queue
    input  logic                               cpl_err_valid_i,                    // non-OK record
    input  logic            [       QID_W-1:0] cpl_err_queue_i,                    // its queue
    input  logic                               err_rec_valid_i,                    // record
    output logic                               err_rec_ready_o,                    // ready
    input  hce_err_rec_t                       err_rec_i,                          // record
    // CSR crossing
    output logic                               csr_req_valid_o,                    // request
    input  logic                               csr_req_ready_i,                    // ready
    output hce_csr_req_t                       csr_req_o,                          // payload
    input  logic                               csr_rsp_valid_i,                    // response
    output logic                               csr_rsp_ready_o,                    // ready
    input  hce_csr_rsp_t                       csr_rsp_i,                          // payload
    // Key load
    output logic                               key_load_valid_o,                   // valid
    input  logic                               key_load_ready_i,                   // ready
    output hce_key_load_t                      key_load_o,                         // key
    // Interrupts
    output logic            [  NUM_QUEUES-1:0] irq_cq_o,                           // per CQ
    output logic                               irq_err_o,                          // error
    // RAS
    input  hce_ecc_evt_t                       rdbuf_evt_i,                        // RAM event
    input  hce_ecc_evt_t                       descbuf_evt_i,                      // RAM event
    input  logic                               rdbuf_scrub_valid_i,                // scrub report
    input  logic            [            15:0] rdbuf_scrub_addr_i,                 // word address
    input  logic                               descbuf_scrub_valid_i,              // scrub report
    input  logic            [            15:0] descbuf_scrub_addr_i,               // word address
    input  logic                               ras_evt_valid_i,                    // engine event
    output logic                               ras_evt_ready_o,                    // ready
    input  hce_ras_evt_t                       ras_evt_i,                          // event
    output hce_ecc_inj_t    [ NUM_RAM_IDS-1:0] inj_o,                              // injection
    input  logic            [ NUM_RAM_IDS-1:0] inj_fired_i,                        // applied
    output hce_scrub_ctrl_t                    scrub_o,                            // scrubbers
    // Security locks
    input  logic                               inj_en_i,                           // life cycle
    input  logic                               ent_evt_i,                          // entropy err
    output logic                               inj_lock_o,                         // INJ_LOCK
    output logic                               key_csr_lock_o,                     // KEY_CSR_LOCK
    input  logic                               key_refused_i,                      // key op refused
    // Inline stream (INLINE_EN; tied off otherwise)
    output hce_inl_prof_t   [INL_PROFILES-1:0] inl_prof_o,                         // profiles
    output logic                               inl_enable_o,                       // INL_CTRL[0]
    output logic                               inl_flush_o,                        // flush pulse
    input  logic                               inl_flush_busy_i,                   // flush busy
    input  logic            [             7:0] inl_pkt_cnt_i,                      // in the table
    input  logic            [            31:0] inl_free_bytes_i,                   // INL_FREE
    input  logic                               inl_cnt_pkt_i,                      // packet in
    input  logic                               inl_cnt_tid_err_i,                  // STREAM_TID
    input  logic                               inl_cnt_tl_i,                       // too-long
    input  logic                               inl_cnt_poison_i,                   // poisoned
    input  logic                               inl_rec_valid_i,                    // error record
    input  hce_err_rec_t                       inl_rec_i,                          // the record
    input  logic                               inl_rec_stream_i,                   // cause bit 7
    input  hce_ecc_evt_t                       pktbuf_evt_i,                       // RAM event
    input  logic                               pktbuf_scrub_valid_i,               // scrub report
    input  logic            [            15:0] pktbuf_scrub_addr_i                 // word address
);

  if (NUM_QUEUES < 1 || NUM_QUEUES > MAX_QUEUES) begin : gen_err_queues
    $error("hce_csr: NUM_QUEUES must be 1 to 8");
  end
  if (NUM_CORES < 1 || NUM_CORES > MAX_CORES) begin : gen_err_cores
    $error("hce_csr: NUM_CORES must be 1 to 4");
  end
  if (NUM_CONTEXTS < 4 || NUM_CONTEXTS > MAX_CONTEXTS) begin : gen_err_contexts
    $error("hce_csr: NUM_CONTEXTS must be 4 to 64");
  end
  if (NUM_KEYS < 2 || NUM_KEYS > MAX_KEYS) begin : gen_err_keys
    $error("hce_csr: NUM_KEYS must be 2 to 16");
  end
  if (AXI_DATA_W != 64 && AXI_DATA_W != 128) begin : gen_err_data_w
    $error("hce_csr: AXI_DATA_W must be 64 or 128");
  end
  if (RD_OUTSTANDING < 2 || RD_OUTSTANDING > MAX_RD_OUTSTANDING ||
      (RD_OUTSTANDING & (RD_OUTSTANDING - 1)) != 0) begin : gen_err_rd_outstanding
    $error("hce_csr: RD_OUTSTANDING must be a power of 2 from 2 to 16");
  end
  if (RD_BUF_BYTES < 512 || RD_BUF_BYTES > 4096) begin : gen_err_rd_buf
    $error("hce_csr: RD_BUF_BYTES must be 512 to 4096");
  end
  if (WR_OUTSTANDING < 2 || WR_OUTSTANDING > MAX_WR_OUTSTANDING) begin : gen_err_wr_outstanding
    $error("hce_csr: WR_OUTSTANDING must be 2 to 8");
  end
  if (PREFETCH_PER_QUEUE != 4) begin : gen_err_prefetch
    $error("hce_csr: PREFETCH_PER_QUEUE must be 4");
  end
  if (TREE_STACK_ENTRIES != 64) begin : gen_err_stack
    $error("hce_csr: TREE_STACK_ENTRIES must be 64");
  end
  if (DISPATCH_WINDOW < 4 || DISPATCH_WINDOW > MAX_WINDOW) begin : gen_err_window
    $error("hce_csr: DISPATCH_WINDOW must be 4 to 16");
  end

  logic                   reg_wr_valid;
  logic [ CSR_ADDR_W-1:0] reg_wr_addr;
  logic [           31:0] reg_wr_data;
  logic [            3:0] reg_wr_strb;
  logic                   reg_wr_stall;
  logic                   reg_wr_err;
  logic [ CSR_ADDR_W-1:0] reg_rd_addr;
  logic [           31:0] reg_rd_data;
  logic                   reg_rd_err;
  logic                   regs_wr_hit;
  logic                   regs_wr_ro;
  logic                   regs_wr_err;
  logic                   regs_rd_hit;
  logic [           31:0] regs_rd_data;
  logic                   ras_wr_hit;
  logic                   ras_wr_ro;
  logic                   ras_rd_hit;
  logic [           31:0] ras_rd_data;
  logic                   ras_wr_valid;
  logic [ERR_CAUSE_W-1:0] err_cause;
  logic [ERR_CAUSE_W-1:0] err_cause_all;
  logic                   inj_eng;
  logic                   inj_allow;
  logic                   inl_wr_hit;
  logic                   inl_wr_ro;
  logic                   inl_rd_hit;
  logic [           31:0] inl_rd_data;

  // The RAS unit's causes, and the engine's entropy event (a repeated seed word or an entropy
  // time-out, already a one-cycle aclk pulse from its synchronizer).
  always_comb begin
    err_cause_all = err_cause;
    err_cause_all[ERR_CAUSE_ENTROPY] = err_cause[ERR_CAUSE_ENTROPY] || ent_evt_i;
  end

  hce_csr_axil u_axil (
      .clk_i           (clk_i),
      .rst_ni          (port_rst_ni),
      .int_rst_ni      (rst_ni),
      .rst_ack_i       (rst_ack_i),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready_o),
      .s_axil_awaddr_i (s_axil_awaddr_i),
      .s_axil_wvalid_i (s_axil_wvalid_i),
      .s_axil_wready_o (s_axil_wready_o),
      .s_axil_wdata_i  (s_axil_wdata_i),
      .s_axil_wstrb_i  (s_axil_wstrb_i),
      .s_axil_bvalid_o (s_axil_bvalid_o),
      .s_axil_bready_i (s_axil_bready_i),
      .s_axil_bresp_o  (s_axil_bresp_o),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready_o),
      .s_axil_araddr_i (s_axil_araddr_i),
      .s_axil_rvalid_o (s_axil_rvalid_o),
      .s_axil_rready_i (s_axil_rready_i),
      .s_axil_rdata_o  (s_axil_rdata_o),
      .s_axil_rresp_o  (s_axil_rresp_o),
      .reg_wr_valid_o  (reg_wr_valid),
      .reg_wr_addr_o   (reg_wr_addr),
      .reg_wr_data_o   (reg_wr_data),
      .reg_wr_strb_o   (reg_wr_strb),
      .reg_wr_stall_i  (reg_wr_stall),
      .reg_wr_err_i    (reg_wr_err),
      .reg_rd_addr_o   (reg_rd_addr),
      .reg_rd_data_i   (reg_rd_data),
      .reg_rd_err_i    (reg_rd_err),
      .inj_eng_i       (inj_eng),
      .inj_allow_i     (inj_allow),
      .csr_req_valid_o (csr_req_valid_o),
      .csr_req_ready_i (csr_req_ready_i),
      .csr_req_o       (csr_req_o),
      .csr_rsp_valid_i (csr_rsp_valid_i),
      .csr_rsp_ready_o (csr_rsp_ready_o),
      .csr_rsp_i       (csr_rsp_i)
  );

  hce_csr_regs #(
      .SHA2_ROUNDS_PER_CYCLE(SHA2_ROUNDS_PER_CYCLE),
      .VERIFY               (VERIFY),
      .NUM_QUEUES           (NUM_QUEUES),
      .NUM_CORES            (NUM_CORES),
      .NUM_CONTEXTS         (NUM_CONTEXTS),
      .NUM_KEYS             (NUM_KEYS),
      .AXI_DATA_W           (AXI_DATA_W),
      .RD_OUTSTANDING       (RD_OUTSTANDING),
      .RD_BUF_BYTES         (RD_BUF_BYTES),
      .WR_OUTSTANDING       (WR_OUTSTANDING),
      .PREFETCH_PER_QUEUE   (PREFETCH_PER_QUEUE),
      .TREE_STACK_ENTRIES   (TREE_STACK_ENTRIES),
      .DISPATCH_WINDOW      (DISPATCH_WINDOW),
      .INLINE_EN            (INLINE_EN),
      .MASKED_KECCAK        (MASKED_KECCAK)
  ) u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .wr_valid_i      (reg_wr_valid),
      .wr_addr_i       (reg_wr_addr),
      .wr_data_i       (reg_wr_data),
      .wr_strb_i       (reg_wr_strb),
      .wr_hit_o        (regs_wr_hit),
      .wr_ro_o         (regs_wr_ro),
      .wr_stall_o      (reg_wr_stall),
      .wr_err_o        (regs_wr_err),
      .rd_addr_i       (reg_rd_addr),
      .rd_hit_o        (regs_rd_hit),
      .rd_data_o       (regs_rd_data),
      .qcfg_o          (qcfg_o),
      .sq_tail_wr_o    (sq_tail_wr_o),
      .cq_head_wr_o    (cq_head_wr_o),
      .restart_o       (restart_o),
      .abort_o         (abort_o),
      .eng_enable_o    (eng_enable_o),
      .vfy_cfg_o       (vfy_cfg_o),
      .sq_head_i       (sq_head_i),
      .halted_i        (halted_i),
      .inflight_i      (inflight_i),
      .idle_i          (idle_i),
      .cq_tail_i       (cq_tail_i),
      .cq_irq_i        (cq_irq_i),
      .err_cause_i     (err_cause_all),
      .cpl_done_valid_i(cpl_done_valid_i),
      .cpl_done_queue_i(cpl_done_queue_i),
      .cpl_err_valid_i (cpl_err_valid_i),
      .cpl_err_queue_i (cpl_err_queue_i),
      .key_load_valid_o(key_load_valid_o),
      .key_load_ready_i(key_load_ready_i),
      .key_load_o      (key_load_o),
      .key_csr_lock_i  (key_csr_lock_o),
      .irq_cq_o        (irq_cq_o),
      .irq_err_o       (irq_err_o)
  );

  // The RAS block never stalls; a write held back by the key registers is not a RAS write.
  assign ras_wr_valid = reg_wr_valid && !reg_wr_stall;

  hce_ras #(
      .VERIFY(VERIFY)
  ) u_ras (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .wr_valid_i           (ras_wr_valid),
      .wr_addr_i            (reg_wr_addr),
      .wr_data_i            (reg_wr_data),
      .wr_strb_i            (reg_wr_strb),
      .wr_hit_o             (ras_wr_hit),
      .wr_ro_o              (ras_wr_ro),
      .rd_addr_i            (reg_rd_addr),
      .rd_hit_o             (ras_rd_hit),
      .rd_data_o            (ras_rd_data),
      .err_rec_valid_i      (err_rec_valid_i),
      .err_rec_ready_o      (err_rec_ready_o),
      .err_rec_i            (err_rec_i),
      .err_cause_o          (err_cause),
      .rdbuf_evt_i          (rdbuf_evt_i),
      .descbuf_evt_i        (descbuf_evt_i),
      .rdbuf_scrub_valid_i  (rdbuf_scrub_valid_i),
      .rdbuf_scrub_addr_i   (rdbuf_scrub_addr_i),
      .descbuf_scrub_valid_i(descbuf_scrub_valid_i),
      .descbuf_scrub_addr_i (descbuf_scrub_addr_i),
      .ras_evt_valid_i      (ras_evt_valid_i),
      .ras_evt_ready_o      (ras_evt_ready_o),
      .ras_evt_i            (ras_evt_i),
      .inj_o                (inj_o),
      .inj_eng_o            (inj_eng),
      .inj_fired_i          (inj_fired_i),
      .scrub_o              (scrub_o),
      .inj_en_i             (inj_en_i),
      .inj_allow_o          (inj_allow),
      .inj_lock_o           (inj_lock_o),
      .key_csr_lock_o       (key_csr_lock_o),
      .key_refused_i        (key_refused_i),
      .inl_rec_valid_i      (inl_rec_valid_i),
      .inl_rec_i            (inl_rec_i),
      .inl_rec_stream_i     (inl_rec_stream_i),
      .pktbuf_evt_i         (pktbuf_evt_i),
      .pktbuf_scrub_valid_i (pktbuf_scrub_valid_i),
      .pktbuf_scrub_addr_i  (pktbuf_scrub_addr_i)
  );

  // Inline stream registers: only in a build with the inline path; otherwise their offsets
  // answer SLVERR as unmapped ones.
  if (INLINE_EN) begin : gen_inl
    hce_csr_inl u_inl (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .wr_valid_i   (ras_wr_valid),
        .wr_addr_i    (reg_wr_addr),
        .wr_data_i    (reg_wr_data),
        .wr_strb_i    (reg_wr_strb),
        .wr_hit_o     (inl_wr_hit),
        .wr_ro_o      (inl_wr_ro),
        .rd_addr_i    (reg_rd_addr),
        .rd_hit_o     (inl_rd_hit),
        .rd_data_o    (inl_rd_data),
        .prof_o       (inl_prof_o),
        .enable_o     (inl_enable_o),
        .flush_o      (inl_flush_o),
        .flush_busy_i (inl_flush_busy_i),
        .pkt_cnt_i    (inl_pkt_cnt_i),
        .free_bytes_i (inl_free_bytes_i),
        .cnt_pkt_i    (inl_cnt_pkt_i),
        .cnt_tid_err_i(inl_cnt_tid_err_i),
        .cnt_tl_i     (inl_cnt_tl_i),
        .cnt_poison_i (inl_cnt_poison_i),
        .ring_idx_i   ('0)
    );
  end else begin : gen_no_inl
    assign inl_wr_hit   = 1'b0;
    assign inl_wr_ro    = 1'b0;
    assign inl_rd_hit   = 1'b0;
    assign inl_rd_data  = '0;
    assign inl_prof_o   = '0;
    assign inl_enable_o = 1'b0;
    assign inl_flush_o  = 1'b0;
    logic unused_inl;
    assign unused_inl = ^{inl_flush_busy_i, inl_pkt_cnt_i, inl_free_bytes_i, inl_cnt_pkt_i,
                          inl_cnt_tid_err_i, inl_cnt_tl_i, inl_cnt_poison_i};
  end

  assign reg_wr_err  = !(regs_wr_hit || ras_wr_hit || inl_wr_hit) || (regs_wr_hit && regs_wr_ro) ||
                       (ras_wr_hit && ras_wr_ro) || (inl_wr_hit && inl_wr_ro) || regs_wr_err;
  assign reg_rd_err = !(regs_rd_hit || ras_rd_hit || inl_rd_hit);
  assign reg_rd_data = regs_rd_hit ? regs_rd_data : (inl_rd_hit ? inl_rd_data : ras_rd_data);

endmodule
