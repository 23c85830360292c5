// hce_common_cells_tb: test harness that places one instance of each small common cell.
// Function : brings every cell's ports out to the top level so that one cocotb build tests
//            hce_sync_fifo, hce_skid_buf, hce_rr_arb, hce_wrr_arb, hce_credit_cnt,
//            hce_pulse_sync, hce_req_ack_sync, hce_rst_sync and hce_sync_2ff, and an
//            hce_scrub_ctl beside an hce_ecc_ram_2p with the owner's slot logic (scrub read
//            when no user read, write-back when no user write and no user read of its
//            address). The bound checkers of hce_common_bind apply.
// Latency  : that of each cell.
// Handshake: that of each cell; clk2_i / rst2_ni is the second domain of the two crossings.
module hce_common_cells_tb #(
    parameter int unsigned FIFO_WIDTH = 8,
    parameter int unsigned FIFO_DEPTH = 5,
    parameter int unsigned SKID_WIDTH = 8,
    parameter int unsigned RR_N = 5,
    parameter int unsigned WRR_N = 4,
    parameter int unsigned WRR_WEIGHT_W = 3,
    parameter int unsigned CREDIT_MAX = 5,
    parameter int unsigned CREDIT_INIT = 3,
    parameter int unsigned RA_WIDTH = 16,
    parameter int unsigned SC_DEPTH = 16,
    parameter int unsigned SC_DATA_W = 64,
    localparam int unsigned FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1),
    localparam int unsigned RR_IDX_W = $clog2(RR_N),
    localparam int unsigned WRR_IDX_W = $clog2(WRR_N),
    localparam int unsigned CREDIT_COUNT_W = $clog2(CREDIT_MAX + 1),
    localparam int unsigned SC_ADDR_W = $clog2(SC_DEPTH)
) (
    input  logic                                                         clk_i,
    input  logic                                                         rst_ni,
    input  logic                                                         clk2_i,
    input  logic                                                         rst2_ni,
    // hce_sync_fifo
    input  logic                                                         fifo_in_valid_i,
    output logic                                                         fifo_in_ready_o,
    input  logic                  [    FIFO_WIDTH-1:0]                   fifo_in_data_i,
    output logic                                                         fifo_out_valid_o,
    input  logic                                                         fifo_out_ready_i,
    output logic                  [    FIFO_WIDTH-1:0]                   fifo_out_data_o,
    output logic                  [  FIFO_COUNT_W-1:0]                   fifo_count_o,
    // hce_skid_buf
    input  logic                                                         skid_in_valid_i,
    output logic                                                         skid_in_ready_o,
    input  logic                  [    SKID_WIDTH-1:0]                   skid_in_data_i,
    output logic                                                         skid_out_valid_o,
    input  logic                                                         skid_out_ready_i,
    output logic                  [    SKID_WIDTH-1:0]                   skid_out_data_o,
    // hce_rr_arb
    input  logic                  [          RR_N-1:0]                   rr_req_i,
    input  logic                                                         rr_accept_i,
    output logic                  [          RR_N-1:0]                   rr_gnt_o,
    output logic                  [      RR_IDX_W-1:0]                   rr_gnt_idx_o,
    // hce_wrr_arb
    input  logic                  [         WRR_N-1:0]                   wrr_req_i,
    input  logic                  [         WRR_N-1:0][WRR_WEIGHT_W-1:0] wrr_weight_i,
    input  logic                                                         wrr_accept_i,
    output logic                  [         WRR_N-1:0]                   wrr_gnt_o,
    output logic                  [     WRR_IDX_W-1:0]                   wrr_gnt_idx_o,
    // hce_credit_cnt
    input  logic                                                         cr_take_i,
    input  logic                                                         cr_give_i,
    output logic                                                         cr_avail_o,
    output logic                  [CREDIT_COUNT_W-1:0]                   cr_count_o,
    // hce_pulse_sync (clk_i to clk2_i)
    input  logic                                                         ps_src_pulse_i,
    output logic                                                         ps_dst_pulse_o,
    // hce_req_ack_sync (clk_i to clk2_i)
    input  logic                                                         ra_src_valid_i,
    output logic                                                         ra_src_ready_o,
    input  logic                  [      RA_WIDTH-1:0]                   ra_src_data_i,
    output logic                                                         ra_dst_valid_o,
    input  logic                                                         ra_dst_ready_i,
    output logic                  [      RA_WIDTH-1:0]                   ra_dst_data_o,
    // hce_rst_sync (two inputs, clk_i)
    input  logic                  [               1:0]                   rs_arst_ni,
    output logic                                                         rs_rst_no,
    // hce_sync_2ff (4 bits, reset value 4'b1010, clk2_i)
    input  logic                  [               3:0]                   s2_d_i,
    output logic                  [               3:0]                   s2_q_o,
    // hce_scrub_ctl with hce_ecc_ram_2p (clk_i); user ports of the RAM
    input  logic                                                         sc_enable_i,
    input  logic                                                         sc_live_i,
    input  logic                  [              15:0]                   sc_interval_i,
    input  logic                                                         sc_rd_en_i,
    input  logic                  [     SC_ADDR_W-1:0]                   sc_rd_addr_i,
    output logic                                                         sc_rd_valid_o,
    output logic                  [     SC_DATA_W-1:0]                   sc_rd_data_o,
    input  logic                                                         sc_wr_en_i,
    input  logic                  [     SC_ADDR_W-1:0]                   sc_wr_addr_i,
    input  logic                  [     SC_DATA_W-1:0]                   sc_wr_data_i,
    input  hce_pkg::hce_ecc_inj_t                                        sc_inj_i,
    output logic                                                         sc_inj_fired_o,
    output hce_pkg::hce_ecc_evt_t                                        sc_evt_o,
    output logic                                                         sc_init_done_o,
    output logic                                                         sc_fixed_o,
    output logic                                                         sc_uncorr_o,
    output logic                  [     SC_ADDR_W-1:0]                   sc_uncorr_addr_o,
    output logic                                                         sc_scrub_rd_o,
    output logic                                                         sc_ram_rd_en_o,
    output logic                  [     SC_ADDR_W-1:0]                   sc_ram_rd_addr_o,
    output logic                                                         sc_ram_wr_en_o,
    output logic                  [     SC_ADDR_W-1:0]                   sc_ram_wr_addr_o,
    output logic                  [     SC_DATA_W-1:0]                   sc_ram_wr_data_o
);

  hce_sync_fifo #(
      .WIDTH(FIFO_WIDTH),
      .DEPTH(FIFO_DEPTH)
  ) u_sync_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (fifo_in_valid_i),
      .in_ready_o (fifo_in_ready_o),
      .in_data_i  (fifo_in_data_i),
      .out_valid_o(fifo_out_valid_o),
      .out_ready_i(fifo_out_ready_i),
      .out_data_o (fifo_out_data_o),
      .count_o    (fifo_count_o)
  );

  hce_skid_buf #(
      .WIDTH(SKID_WIDTH)
  ) u_skid_buf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (skid_in_valid_i),
      .in_ready_o (skid_in_ready_o),
      .in_data_i  (skid_in_data_i),
      .out_valid_o(skid_out_valid_o),
      .out_ready_i(skid_out_ready_i),
      .out_data_o (skid_out_data_o)
  );

  hce_rr_arb #(
      .N(RR_N)
  ) u_rr_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (rr_req_i),
      .accept_i (rr_accept_i),
      .gnt_o    (rr_gnt_o),
      .gnt_idx_o(rr_gnt_idx_o)
  );

  hce_wrr_arb #(
      .N(WRR_N),
      .WEIGHT_W(WRR_WEIGHT_W)
  ) u_wrr_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (wrr_req_i),
      .weight_i (wrr_weight_i),
      .accept_i (wrr_accept_i),
      .gnt_o    (wrr_gnt_o),
      .gnt_idx_o(wrr_gnt_idx_o)
  );

  hce_credit_cnt #(
      .MAX (CREDIT_MAX),
      .INIT(CREDIT_INIT)
  ) u_credit_cnt (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .take_i (cr_take_i),
      .give_i (cr_give_i),
      .avail_o(cr_avail_o),
      .count_o(cr_count_o)
  );

  hce_pulse_sync u_pulse_sync (
      .src_clk_i  (clk_i),
      .src_rst_ni (rst_ni),
      .src_pulse_i(ps_src_pulse_i),
      .dst_clk_i  (clk2_i),
      .dst_rst_ni (rst2_ni),
      .dst_pulse_o(ps_dst_pulse_o)
  );

  hce_req_ack_sync #(
      .WIDTH(RA_WIDTH)
  ) u_req_ack_sync (
      .src_clk_i  (clk_i),
      .src_rst_ni (rst_ni),
      .src_valid_i(ra_src_valid_i),
      .src_ready_o(ra_src_ready_o),
      .src_data_i (ra_src_data_i),
      .dst_clk_i  (clk2_i),
      .dst_rst_ni (rst2_ni),
      .dst_valid_o(ra_dst_valid_o),
      .dst_ready_i(ra_dst_ready_i),
      .dst_data_o (ra_dst_data_o)
  );

  hce_rst_sync #(
      .N_IN(2)
  ) u_rst_sync (
      .clk_i  (clk_i),
      .arst_ni(rs_arst_ni),
      .rst_no (rs_rst_no)
  );

  hce_sync_2ff #(
      .WIDTH(4),
      .RESET_VALUE(4'b1010)
  ) u_sync_2ff (
      .clk_i (clk2_i),
      .rst_ni(rst2_ni),
      .d_i   (s2_d_i),
      .q_o   (s2_q_o)
  );

  // Scrub controller beside a SECDED RAM, with the owner's slot logic.
  hce_pkg::hce_scrub_ctrl_t                 sc_ctrl;
  logic                                     sc_rd_req;
  logic                     [SC_ADDR_W-1:0] sc_rd_addr;
  logic                                     sc_rd_gnt;
  logic                                     sc_wb_req;
  logic                     [SC_ADDR_W-1:0] sc_wb_addr;
  logic                     [SC_DATA_W-1:0] sc_wb_data;
  logic                                     sc_wb_gnt;
  logic                     [          1:0] sc_tag_q;
  logic                                     sc_ram_rd_en;
  logic                     [SC_ADDR_W-1:0] sc_ram_rd_addr;
  logic                                     sc_ram_rd_valid;
  logic                     [SC_DATA_W-1:0] sc_ram_rd_data;

  assign sc_ctrl.enable = sc_enable_i;
  assign sc_ctrl.interval = sc_interval_i;
  assign sc_rd_gnt = sc_rd_req & ~sc_rd_en_i & ~(sc_wr_en_i & (sc_wr_addr_i == sc_rd_addr));
  assign sc_wb_gnt = sc_wb_req & ~sc_wr_en_i & ~(sc_rd_en_i & (sc_rd_addr_i == sc_wb_addr));
  assign sc_ram_rd_en = sc_rd_en_i | sc_rd_gnt;
  assign sc_ram_rd_addr = sc_rd_en_i ? sc_rd_addr_i : sc_rd_addr;
  assign sc_ram_wr_en_o = sc_wr_en_i | sc_wb_gnt;
  assign sc_ram_wr_addr_o = sc_wr_en_i ? sc_wr_addr_i : sc_wb_addr;
  assign sc_ram_wr_data_o = sc_wr_en_i ? sc_wr_data_i : sc_wb_data;
  assign sc_rd_valid_o = sc_ram_rd_valid & ~sc_tag_q[1];
  assign sc_rd_data_o = sc_ram_rd_data;
  assign sc_scrub_rd_o = sc_rd_gnt;
  assign sc_ram_rd_en_o = sc_ram_rd_en;
  assign sc_ram_rd_addr_o = sc_ram_rd_addr;
  assign sc_ram_rd_en_o = sc_ram_rd_en;
  assign sc_ram_rd_addr_o = sc_ram_rd_addr;

  // Which reads in flight are scrub reads.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sc_tag_q <= '0;
    end else begin
      sc_tag_q <= {sc_tag_q[0], sc_rd_gnt};
    end
  end

  hce_ecc_ram_2p #(
      .DATA_W(SC_DATA_W),
      .DEPTH (SC_DEPTH)
  ) u_sc_ram (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .wr_en_i    (sc_ram_wr_en_o),
      .wr_addr_i  (sc_ram_wr_addr_o),
      .wr_data_i  (sc_ram_wr_data_o),
      .rd_en_i    (sc_ram_rd_en),
      .rd_addr_i  (sc_ram_rd_addr),
      .rd_valid_o (sc_ram_rd_valid),
      .rd_data_o  (sc_ram_rd_data),
      .inj_i      (sc_inj_i),
      .inj_skip_i (1'b0),
      .inj_fired_o(sc_inj_fired_o),
      .evt_o      (sc_evt_o)
  );

  hce_scrub_ctl #(
      .DEPTH  (SC_DEPTH),
      .DATA_W (SC_DATA_W),
      .RSP_LAT(2),
      .INIT   (1'b1)
  ) u_scrub_ctl (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ctrl_i       (sc_ctrl),
      .init_done_o  (sc_init_done_o),
      .rd_req_o     (sc_rd_req),
      .rd_addr_o    (sc_rd_addr),
      .rd_gnt_i     (sc_rd_gnt),
      .rd_live_i    (sc_live_i),
      .rsp_valid_i  (sc_ram_rd_valid),
      .rsp_data_i   (sc_ram_rd_data),
      .rsp_corr_i   (sc_evt_o.corr),
      .rsp_uncorr_i (sc_evt_o.uncorr),
      .rsp_scrub_o  (),
      .rsp_live_o   (),
      .usr_rd_en_i  (sc_rd_en_i),
      .usr_rd_addr_i(sc_rd_addr_i),
      .usr_wr_en_i  (sc_wr_en_i),
      .usr_wr_addr_i(sc_wr_addr_i),
      .wb_req_o     (sc_wb_req),
      .wb_addr_o    (sc_wb_addr),
      .wb_data_o    (sc_wb_data),
      .wb_gnt_i     (sc_wb_gnt),
      .fixed_o      (sc_fixed_o),
      .uncorr_o     (sc_uncorr_o),
      .uncorr_addr_o(sc_uncorr_addr_o)
  );

endmodule
