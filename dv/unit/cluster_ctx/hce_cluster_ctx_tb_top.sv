// hce_cluster_ctx_tb_top: unit-test harness of the cluster's save/restore engine.
// Function : instantiates hce_cluster_ctx and brings the lane request fields, the core's
//            save/restore port, the padding lane's session state and restore writes, and the
//            context-store port out as flat ports for the cocotb testbench.
// Latency  : none added (wires only).
// Handshake: as in the unit (lane requests are levels until the done pulse).
module hce_cluster_ctx_tb_top
  import hce_pkg::*;
  import hce_cluster_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // Lane requests (one lane's fields at a time, lane_sel_i chooses which)
    input  logic [      LANES-1:0] save_req_i,
    input  logic [      LANES-1:0] rst_req_i,
    input  logic [ CTX_SLOT_W-1:0] req_slot_i,
    input  logic [            3:0] req_alg_i,
    input  logic [            7:0] req_op_i,
    input  logic                   req_sqz_i,
    input  logic [            7:0] req_sqz_pos_i,
    input  logic                   req_mid_i,
    input  logic [            7:0] req_key_slot_i,
    input  logic [            7:0] req_key_gen_i,
    input  logic                   req_key_chk_i,
    input  logic [      LANES-1:0] kill_i,
    output logic [      LANES-1:0] done_o,
    output logic [            1:0] res_o,
    output logic                   core_req_o,
    input  logic                   core_idle_i,
    // Core save/restore port
    output logic                   core_rd_en_o,
    output logic [STATE_IDX_W-1:0] core_rd_idx_o,
    output logic                   core_rd_bb_o,
    input  logic [     WORD_W-1:0] core_rd_data_i,
    output logic [            1:0] core_chk_o,
    output logic                   core_wr_en_o,
    output logic [STATE_IDX_W-1:0] core_wr_idx_o,
    output logic [      LANES-1:0] core_wr_half_o,
    output logic [     WORD_W-1:0] core_wr_data_o,
    output logic                   core_wr_mid_o,
    // Padding lane: byte count (widx and packer empty: whole blocks), restore writes
    input  logic [          127:0] pad_cnt_i,
    output logic                   pad_rs_valid_o,
    output logic [            1:0] pad_rs_kind_o,
    // Context store
    output logic                   ctx_req_valid_o,
    input  logic                   ctx_req_ready_i,
    output logic [            1:0] ctx_req_op_o,
    output logic [ CTX_SLOT_W-1:0] ctx_req_slot_o,
    output logic [ CTX_WIDX_W-1:0] ctx_req_widx_o,
    output logic                   ctx_req_set_valid_o,
    output logic [     WORD_W-1:0] ctx_req_wdata_o,
    input  logic                   ctx_rsp_valid_i,
    input  logic [     WORD_W-1:0] ctx_rsp_rdata_i,
    input  logic                   ctx_rsp_slot_valid_i,
    input  logic                   ctx_rsp_corr_i,
    input  logic                   ctx_rsp_uncorr_i
);

  hce_ctx_lane_req_t                 lane_req;
  hce_ctx_lane_req_t [    LANES-1:0] lane_ctx;
  hce_pad_sess_t     [    LANES-1:0] sess;
  hce_ctx_res_e                      res;
  hce_ctx_meta_t                     meta;
  logic              [    LANES-1:0] lock;
  logic              [LANE_ID_W-1:0] rd_half;
  hce_pad_rs_t                       pad_rs;
  hce_ctx_req_t                      ctx_req;
  hce_ctx_rsp_t                      ctx_rsp;

  always_comb begin
    lane_req          = '0;
    lane_req.slot     = req_slot_i;
    lane_req.alg      = hce_alg_e'(req_alg_i);
    lane_req.op       = hce_op_e'(req_op_i);
    lane_req.sqz      = req_sqz_i;
    lane_req.sqz_pos  = req_sqz_pos_i;
    lane_req.mid      = req_mid_i;
    lane_req.key_slot = req_key_slot_i;
    lane_req.key_gen  = req_key_gen_i;
    lane_req.key_chk  = req_key_chk_i;
    for (int unsigned l = 0; l < LANES; l++) begin
      lane_ctx[l] = lane_req;
      sess[l]     = '0;
      sess[l].cnt = pad_cnt_i;
    end
  end

  always_comb begin
    ctx_rsp            = '0;
    ctx_rsp.rdata      = ctx_rsp_rdata_i;
    ctx_rsp.slot_valid = ctx_rsp_slot_valid_i;
    ctx_rsp.corr       = ctx_rsp_corr_i;
    ctx_rsp.uncorr     = ctx_rsp_uncorr_i;
  end

  assign res_o               = res;
  assign pad_rs_kind_o       = pad_rs.kind;
  assign ctx_req_op_o        = ctx_req.op;
  assign ctx_req_slot_o      = ctx_req.slot;
  assign ctx_req_widx_o      = ctx_req.widx;
  assign ctx_req_set_valid_o = ctx_req.set_valid;
  assign ctx_req_wdata_o     = ctx_req.wdata;

  // Time-zero guard: with random initial values the simulator may see a clock edge with rst_ni
  // high before the testbench drives it; the unit stays in reset until rst_ni was seen low.
  logic tb_rst_seen;
  logic dut_rst_n;
  initial tb_rst_seen = 1'b0;
  // A set-only flag, not a latch in the design: testbench only.
  // verilator lint_off LATCH
  always @(rst_ni) if (!rst_ni) tb_rst_seen = 1'b1;
  // verilator lint_on LATCH
  assign dut_rst_n = rst_ni & tb_rst_seen;

  hce_cluster_ctx u_ctx (
      .clk_i             (clk_i),
      .rst_ni            (dut_rst_n),
      .lane_save_req_i   (save_req_i),
      .lane_rst_req_i    (rst_req_i),
      .lane_ctx_i        (lane_ctx),
      .lane_kill_i       (kill_i),
      .ctx_lane_done_o   (done_o),
      .ctx_lane_res_o    (res),
      .ctx_lane_meta_o   (meta),
      .ctx_lane_lock_o   (lock),
      .ctx_core_req_o    (core_req_o),
      .core_idle_i       (core_idle_i),
      .ctx_core_rd_en_o  (core_rd_en_o),
      .ctx_core_rd_idx_o (core_rd_idx_o),
      .ctx_core_rd_bb_o  (core_rd_bb_o),
      .ctx_core_rd_half_o(rd_half),
      .core_ctx_rd_data_i(core_rd_data_i),
      .ctx_core_chk_o    (core_chk_o),
      .ctx_core_wr_en_o  (core_wr_en_o),
      .ctx_core_wr_idx_o (core_wr_idx_o),
      .ctx_core_wr_half_o(core_wr_half_o),
      .ctx_core_wr_data_o(core_wr_data_o),
      .ctx_core_wr_mid_o (core_wr_mid_o),
      .pad_ctx_sess_i    (sess),
      .ctx_pad_rs_valid_o(pad_rs_valid_o),
      .ctx_pad_rs_o      (pad_rs),
      .ctx_req_valid_o   (ctx_req_valid_o),
      .ctx_req_ready_i   (ctx_req_ready_i),
      .ctx_req_o         (ctx_req),
      .ctx_rsp_valid_i   (ctx_rsp_valid_i),
      .ctx_rsp_i         (ctx_rsp)
  );

endmodule
