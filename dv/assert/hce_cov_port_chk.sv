// hce_cov_port_chk: test-plan cover points seen at the ports of hce_top (cover properties, bound
// into hce_top; make coverage reads their counts, --coverage-user).
// Function : each cover property is named after its point of doc/testplan.rst (NAME, or
//            NAME__part). Events: AXI4 manager channels (stalls, ID classes, error responses,
//            burst shapes, addresses, streaming reads), AXI4-Lite register writes and reads by
//            address and value, the sideband key port, the interrupts, and each reset asserted
//            while bus transactions are outstanding (for aresetn, outstanding in the cycle
//            before, since aresetn clears the counters). Spill reads are seen at the read DMA
//            (hce_cov_spill_chk, hce_cov_rdma_chk): they carry data-class IDs.
// Latency  : sampled at the rising edge of aclk; disabled while aresetn is low, except the
//            reset points, which sample the reset inputs at aclk.
// Handshake: observes only.
// The checker reads only the fields its points need.
/* verilator lint_off UNUSEDSIGNAL */
module hce_cov_port_chk
  import hce_pkg::*;
#(
    parameter  int unsigned NUM_QUEUES = 8,
    parameter  int unsigned AXI_DATA_W = 128,
    localparam int unsigned BeatBytes  = AXI_DATA_W / 8
) (
    input logic                  aclk,
    input logic                  aresetn,
    input logic                  eresetn,
    input logic                  awvalid,
    input logic                  awready,
    input logic [  AXI_ID_W-1:0] awid,
    input logic [    ADDR_W-1:0] awaddr,
    input logic                  wvalid,
    input logic                  wready,
    input logic                  wlast,
    input logic                  bvalid,
    input logic                  bready,
    input logic [  AXI_ID_W-1:0] bid,
    input logic [           1:0] bresp,
    input logic                  arvalid,
    input logic                  arready,
    input logic [  AXI_ID_W-1:0] arid,
    input logic [    ADDR_W-1:0] araddr,
    input logic [ AXI_LEN_W-1:0] arlen,
    input logic                  rvalid,
    input logic                  rready,
    input logic [  AXI_ID_W-1:0] rid,
    input logic [           1:0] rresp,
    input logic                  rlast,
    input logic [CSR_ADDR_W-1:0] s_awaddr,
    input logic                  s_awvalid,
    input logic                  s_awready,
    input logic [          31:0] s_wdata,
    input logic                  s_wvalid,
    input logic                  s_wready,
    input logic [           1:0] s_bresp,
    input logic                  s_bvalid,
    input logic                  s_bready,
    input logic [CSR_ADDR_W-1:0] s_araddr,
    input logic                  s_arvalid,
    input logic                  s_arready,
    input logic [          31:0] s_rdata,
    input logic                  s_rvalid,
    input logic                  s_rready,
    input logic                  key_valid,
    input logic                  key_ready,
    input logic                  key_zeroize,
    input logic [NUM_QUEUES-1:0] irq_cq,
    input logic                  irq_err
);

  localparam logic [1:0] IdcData = 2'd0;
  localparam logic [1:0] IdcDesc = 2'd1;
  localparam logic [1:0] IdcSpill = 2'd2;
  localparam int unsigned QregEnd = QREG_BASE + MAX_QUEUES * QREG_STRIDE;

  logic aw_hs;
  logic ar_hs;
  logic r_hs;
  logic b_hs;
  assign aw_hs = awvalid && awready;
  assign ar_hs = arvalid && arready;
  assign r_hs  = rvalid && rready;
  assign b_hs  = bvalid && bready;

  // AXI4-Lite accesses: the address of the last AW, the data of the last W, at the B handshake;
  // the address of the last AR at the R handshake.
  logic [CSR_ADDR_W-1:0] wa_q;
  logic [          31:0] wd_q;
  logic [CSR_ADDR_W-1:0] ra_q;
  logic                  wr;
  logic                  rd;
  logic                  wq;  // a queue register
  logic [           5:0] woff;
  logic                  rq;
  logic [           5:0] roff;
  assign wr   = s_bvalid && s_bready;
  assign rd   = s_rvalid && s_rready;
  assign wq   = (32'(wa_q) >= QREG_BASE) && (32'(wa_q) < QregEnd);
  assign woff = 6'(32'(wa_q) - QREG_BASE);
  assign rq   = (32'(ra_q) >= QREG_BASE) && (32'(ra_q) < QregEnd);
  assign roff = 6'(32'(ra_q) - QREG_BASE);

  always_ff @(posedge aclk) begin
    if (s_awvalid && s_awready) wa_q <= s_awaddr;
    if (s_wvalid && s_wready) wd_q <= s_wdata;
    if (s_arvalid && s_arready) ra_q <= s_araddr;
  end

  function automatic logic wreg(logic [CSR_ADDR_W-1:0] a, int unsigned reg_addr);
    return 32'(a) == reg_addr;
  endfunction

  // Outstanding reads and open write bursts at the port; cycles since events.
  logic [ 7:0] rd_out_q;
  logic [ 7:0] wr_open_q;  // AWs whose last W beat has not passed
  logic [ 7:0] b_out_q;  // AWs without their BRESP
  logic [ 7:0] stream_q;  // consecutive read beats
  logic [15:0] since_db_q;  // cycles since the last SQ_TAIL doorbell
  logic [15:0] since_kc_q;  // cycles since the last KEY_CTRL write
  logic        e_prev_q;
  logic        a_prev_q;
  // A reset under traffic was seen: initialized, not reset (it must outlive the resets).
  /* verilator lint_off PROCASSINIT */
  logic        rst_traffic_q = 1'b0;
  logic        traffic_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge aclk) begin
    e_prev_q <= eresetn;
    a_prev_q <= aresetn;
  end

  always_ff @(posedge aclk or negedge aresetn) begin
    if (!aresetn) begin
      rd_out_q   <= '0;
      wr_open_q  <= '0;
      b_out_q    <= '0;
      stream_q   <= '0;
      since_db_q <= 16'hFFFF;
      since_kc_q <= 16'hFFFF;
    end else begin
      rd_out_q  <= rd_out_q + 8'(ar_hs) - 8'(r_hs && rlast);
      wr_open_q <= wr_open_q + 8'(aw_hs) - 8'(wvalid && wready && wlast);
      b_out_q   <= b_out_q + 8'(aw_hs) - 8'(b_hs);
      stream_q  <= r_hs ? ((stream_q == 8'hFF) ? stream_q : stream_q + 1'b1) : '0;
      if (since_db_q != 16'hFFFF) since_db_q <= since_db_q + 1'b1;
      if (since_kc_q != 16'hFFFF) since_kc_q <= since_kc_q + 1'b1;
      if (wr && wq && woff == 6'(QREG_SQ_TAIL)) since_db_q <= '0;
      if (wr && wreg(wa_q, REG_KEY_CTRL)) since_kc_q <= '0;
    end
  end

  logic traffic;
  logic e_fall;
  logic a_fall;
  assign traffic = (rd_out_q != '0) || (b_out_q != '0);

  // Traffic of the previous cycle, kept across resets (aresetn clears the counters at once, so
  // at the edge that sees aresetn low they read zero; this flop still holds the last value).
  always_ff @(posedge aclk) begin
    traffic_q <= traffic;
  end
  assign e_fall = e_prev_q && !eresetn;
  assign a_fall = a_prev_q && !aresetn;

  // Kept across resets (no reset of its own): set by the first reset under traffic of the test.
  always_ff @(posedge aclk) begin
    if ((e_fall && traffic) || (a_fall && traffic_q)) begin
      rst_traffic_q <= 1'b1;
    end
  end

  `define HCE_COV(name, expr) \
  name : cover property (@(posedge aclk) disable iff (!aresetn) (expr));
  `define HCE_COV_RST(name, expr) \
  name : cover property (@(posedge aclk) (expr));

  `HCE_COV(UC1_AXI_BACKPRESSURE__AW, awvalid && !awready)
  `HCE_COV(UC1_AXI_BACKPRESSURE__W, wvalid && !wready)
  `HCE_COV(UC1_AXI_BACKPRESSURE__AR, arvalid && !arready)
  `HCE_COV(UC1_AXI_BACKPRESSURE__B_LATE, b_out_q >= 8'd2 && !bvalid)
  `HCE_COV(UC1_AXI_BACKPRESSURE__R_OUT_OF_ORDER, r_hs && rid != arid && rd_out_q >= 8'd2)
  `HCE_COV(Q_WRR_WEIGHTS__ZERO, wr && wq && woff == 6'(QREG_CTRL) && wd_q[0] && wd_q[15:8] == 0)
  `HCE_COV(Q_WRR_WEIGHTS__EIGHT, wr && wq && woff == 6'(QREG_CTRL) && wd_q[0] && wd_q[15:8] == 8)
  `HCE_COV(Q_PREFETCH_BURST,
           ar_hs && arid[5:4] == IdcDesc && (32'(arlen) + 1) * BeatBytes == 4 * 64)
  `HCE_COV(Q_PREFETCH_ONE_BURST,
           ar_hs && arid[5:4] == IdcDesc && (32'(arlen) + 1) * BeatBytes >= 2 * 64)
  `HCE_COV(Q_DOORBELL_TO_AR, ar_hs && arid[5:4] == IdcDesc && since_db_q <= 16'd3)
  `HCE_COV(Q_ABORT__CMD, wr && wq && woff == 6'(QREG_CMD) && wd_q[1])
  `HCE_COV(Q_DISABLE, wr && wq && woff == 6'(QREG_CTRL) && !wd_q[0])
  `HCE_COV(Q_IRQ_PER_CQ__ANY, irq_cq != '0)
  `HCE_COV(Q_IRQ_PER_CQ__LAST_QUEUE, irq_cq[NUM_QUEUES-1])
  `HCE_COV(Q_ENGINE_ENABLE, wr && wreg(wa_q, REG_CTRL) && wd_q[0])
  `HCE_COV(Q_ADDRESS_48BIT, ar_hs && araddr[ADDR_W-1:32] != '0)
  `HCE_COV(UC2_TREE_SPILL__WRITE, aw_hs && awid[5:4] == IdcSpill)
  `HCE_COV(UC2_TREE_SPILL_BUS__WRITE, b_hs && bid[5:4] == IdcSpill && bresp[1])
  `HCE_COV(UC3_KEY_READBACK_ZERO,
           rd && 32'(ra_q) >= REG_KEY_DATA_BASE && 32'(ra_q) < REG_KEY_CTRL && s_rdata == '0)
  `HCE_COV(UC3_KEY_LOAD_PATH__SIDEBAND, key_valid && key_ready && !key_zeroize)
  `HCE_COV(UC3_KEY_LOAD_PATH__CSR, wr && wreg(wa_q, REG_KEY_CTRL) && s_bresp == 2'b00)
  `HCE_COV(UC3_KEY_SLOT_RANGE, wr && (wreg(wa_q, REG_KEY_CTRL) || wreg(wa_q, REG_KEY_ZEROIZE
           )) && s_bresp == 2'b10)
  `HCE_COV(UC3_KEY_LOAD_MIX, key_valid && key_ready && since_kc_q < 16'd200)
  `HCE_COV(UC5_SCRUB, wr && wreg(wa_q, REG_SCRUB_CTRL) && wd_q[0])
  `HCE_COV(UC5_ERR_IRQ_OVERFLOW__OVERFLOW, rd && wreg(ra_q, REG_ERRLOG_STATUS) && s_rdata[8])
  `HCE_COV(UC5_ERR_IRQ_OVERFLOW__IRQ, irq_err)
  `HCE_COV(UC5_HALT_RESTART, wr && wq && woff == 6'(QREG_CMD) && wd_q[0])
  `HCE_COV_RST(RST_ENGINE_DOMAIN_UNDER_TRAFFIC, aresetn && e_fall && traffic)
  `HCE_COV_RST(RST_ENGINE_DOMAIN_PORT_GUARD, aresetn && e_fall && wr_open_q != '0)
  `HCE_COV_RST(RST_BUS_DOMAIN_UNDER_TRAFFIC, eresetn && a_fall && traffic_q)
  `HCE_COV_RST(RST_BOTH_UNDER_TRAFFIC, !eresetn && !aresetn && (e_fall || a_fall) && traffic_q)
  `HCE_COV(RST_CLEAN_AFTER_RESET, rst_traffic_q && b_hs && bid[5:4] == IdcDesc)
  `HCE_COV_RST(RST_RANDOM_INITIAL_STATE, aresetn && !a_prev_q)
  `HCE_COV(AXI_PORT_RULES__AR, ar_hs)
  `HCE_COV(AXI_PORT_RULES__AW, aw_hs)
  `HCE_COV(AXI_RECORD_AFTER_DATA_BRESP, aw_hs && awid[5:4] == IdcDesc)
  `HCE_COV(AXI_NO_STRAY_WRITE, aw_hs && awid[5:4] == IdcData && awaddr[3:0] != '0)
  `HCE_COV(SVA_BOUND_CHECKERS, aresetn && eresetn)
  `HCE_COV(PERF_LATENCY_320, b_hs && bid[5:4] == IdcDesc && since_db_q <= 16'd320)
  `HCE_COV(PERF_READ_UTIL_75, stream_q == 8'd64)
  `HCE_COV(Q_STATUS_DIRECT__READ, rd && rq && roff == 6'(QREG_STATUS) && s_rdata[15:8] != '0)
  `HCE_COV(DMA_SPILL_WRITE, aw_hs && awid[5:4] == IdcSpill)
  `HCE_COV(CSR_AXIL_ERESET, !eresetn && ((s_awvalid && s_awready) || (s_arvalid && s_arready)))
  `HCE_COV(CSR_ID_FEATURES, rd && wreg(ra_q, REG_FEATURE))
  `HCE_COV(CSR_IRQ_COALESCE, wr && wq && woff == 6'(QREG_IRQ_COAL) && wd_q[7:0] > 8'd1)
  `HCE_COV(CSR_QUEUE_COUNTERS, rd && rq && roff == 6'(QREG_CPL_CNT) && s_rdata != '0)
  `HCE_COV(CSR_RESET_VALUES, rd && wreg(ra_q, REG_ID))
  `HCE_COV(END_STATE_QUIESCENT, rd && wreg(ra_q, REG_STATUS) && s_rdata[0])
  `HCE_COV(RAS_SCRUB_BUS, wr && wreg(wa_q, REG_SCRUB_CTRL) && wd_q[0] && wd_q[31:16] == 16'd1)
  `HCE_COV(RAS_ENG_INJECT, wr && wreg(wa_q, REG_INJECT
           ) && wd_q[5] && wd_q[3:0] == 4'(RAM_STATE_BANK))

  `undef HCE_COV
  `undef HCE_COV_RST

  logic unused_cov_port;
  assign unused_cov_port = ^{IdcData, arlen};

endmodule
/* verilator lint_on UNUSEDSIGNAL */
