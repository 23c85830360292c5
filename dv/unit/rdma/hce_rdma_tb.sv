// hce_rdma_tb: cocotb harness of the read DMA.
// Function : instantiates hce_rdma with flat ports (the per-stream arrays and the payload
//            structs as plain vectors for the Python testbench) and the AXI4 manager checker
//            on its AR and R channels (write channels idle).
// Latency  : none added.
// Handshake: those of hce_rdma.
module hce_rdma_tb
  import hce_pkg::*;
#(
    parameter int unsigned AXI_DATA_W = 128,
    parameter int unsigned RD_OUTSTANDING = 16,
    parameter int unsigned RD_BUF_BYTES = 4096,
    parameter int unsigned NUM_CORES = 4,
    localparam int unsigned NUM_STREAMS = 2 * NUM_CORES,
    localparam int unsigned META_W = $bits(hce_rd_meta_t)
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // Commands
    input  logic                              cmd_valid_i,
    output logic                              cmd_ready_o,
    input  logic [              STREAM_W-1:0] cmd_stream_i,
    input  logic [                ADDR_W-1:0] cmd_addr_i,
    input  logic [                 LEN_W-1:0] cmd_len_i,
    input  logic                              cmd_spill_i,
    input  logic [                       7:0] cmd_spill_seq_i,
    // Spill BRESPs taken per core (core c in slice c), as the write DMA counts them
    input  logic [           NUM_CORES*8-1:0] spill_done_cnt_i,
    // AR
    output logic                              ar_valid_o,
    input  logic                              ar_ready_i,
    output logic [              AXI_ID_W-1:0] ar_id_o,
    output logic [                ADDR_W-1:0] ar_addr_o,
    output logic [             AXI_LEN_W-1:0] ar_len_o,
    output logic [                       2:0] ar_size_o,
    // R
    input  logic                              r_valid_i,
    output logic                              r_ready_o,
    input  logic [              AXI_ID_W-1:0] r_id_i,
    input  logic [                       1:0] r_resp_i,
    input  logic                              r_last_i,
    input  logic [            AXI_DATA_W-1:0] r_data_i,
    // Stream outputs, stream s in slice s
    output logic [           NUM_STREAMS-1:0] out_valid_o,
    input  logic [           NUM_STREAMS-1:0] out_ready_i,
    output logic [    NUM_STREAMS*META_W-1:0] out_meta_o,
    output logic [NUM_STREAMS*AXI_DATA_W-1:0] out_data_o,
    // RAS
    input  logic                              inj_arm_i,
    input  logic                              inj_dbl_i,
    input  logic [                       7:0] inj_bit_a_i,
    input  logic [                       7:0] inj_bit_b_i,
    output logic                              inj_fired_o,
    output logic                              evt_corr_o,
    output logic                              evt_uncorr_o,
    input  logic                              scrub_en_i,
    input  logic [                      15:0] scrub_interval_i,
    output logic                              scrub_uncorr_o,
    output logic [                      15:0] scrub_uncorr_addr_o
);

  hce_rd_cmd_t                   cmd;
  hce_axi_ax_t                   ar;
  hce_axi_r_t                    r;
  hce_rd_meta_t                  meta            [NUM_STREAMS];
  logic         [AXI_DATA_W-1:0] data            [NUM_STREAMS];
  hce_ecc_inj_t                  inj;
  hce_ecc_evt_t                  evt;
  logic                          unused_evt_addr;

  assign cmd.stream    = cmd_stream_i;
  assign cmd.job_id    = '0;
  assign cmd.addr      = cmd_addr_i;
  assign cmd.len       = cmd_len_i;
  assign cmd.spill     = cmd_spill_i;
  assign cmd.spill_seq = cmd_spill_seq_i;
  assign r.id          = r_id_i;
  assign r.resp        = r_resp_i;
  assign r.last        = r_last_i;
  assign inj.arm       = inj_arm_i;
  assign inj.dbl       = inj_dbl_i;
  assign inj.bit_a     = inj_bit_a_i;
  assign inj.bit_b     = inj_bit_b_i;

  // Time-zero guard: with random initial values the simulator may see a clock edge with rst_ni
  // high before the testbench drives it; the units stay in reset until rst_ni was seen low.
  logic tb_rst_seen;
  logic dut_rst_n;
  initial tb_rst_seen = 1'b0;
  // A set-only flag of the testbench, not design logic.
  // verilator lint_off LATCH
  always @(rst_ni) if (!rst_ni) tb_rst_seen = 1'b1;
  // verilator lint_on LATCH
  assign dut_rst_n = rst_ni & tb_rst_seen;

  hce_rdma #(
      .AXI_DATA_W    (AXI_DATA_W),
      .RD_OUTSTANDING(RD_OUTSTANDING),
      .RD_BUF_BYTES  (RD_BUF_BYTES),
      .NUM_CORES     (NUM_CORES)
  ) u_dut (
      .clk_i              (clk_i),
      .rst_ni             (dut_rst_n),
      .cmd_valid_i        (cmd_valid_i),
      .cmd_ready_o        (cmd_ready_o),
      .cmd_i              (cmd),
      .spill_done_cnt_i   (spill_done_cnt_i),
      .ar_valid_o         (ar_valid_o),
      .ar_ready_i         (ar_ready_i),
      .ar_o               (ar),
      .r_valid_i          (r_valid_i),
      .r_ready_o          (r_ready_o),
      .r_i                (r),
      .r_data_i           (r_data_i),
      .out_valid_o        (out_valid_o),
      .out_ready_i        (out_ready_i),
      .out_meta_o         (meta),
      .out_data_o         (data),
      .evt_o              (evt),
      .inj_i              (inj),
      .inj_fired_o        (inj_fired_o),
      .scrub_i            ({scrub_en_i, scrub_interval_i}),
      .scrub_uncorr_o     (scrub_uncorr_o),
      .scrub_uncorr_addr_o(scrub_uncorr_addr_o)
  );

  assign ar_id_o         = ar.id;
  assign ar_addr_o       = ar.addr;
  assign ar_len_o        = ar.len;
  assign ar_size_o       = ar.size;
  assign evt_corr_o      = evt.corr;
  assign evt_uncorr_o    = evt.uncorr;
  // The event address is not checked here (the ECC RAM's own tests cover it).
  assign unused_evt_addr = ^evt.addr;

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : gen_flat
    assign out_meta_o[s*META_W+:META_W]         = meta[s];
    assign out_data_o[s*AXI_DATA_W+:AXI_DATA_W] = data[s];
  end

  hce_axi4_mgr_chk #(
      .AXI_DATA_W (AXI_DATA_W),
      .RD_DATA_MAX(RD_OUTSTANDING)
  ) u_axi_chk (
      .clk_i    (clk_i),
      .rst_ni   (dut_rst_n),
      .awid_i   ('0),
      .awaddr_i ('0),
      .awlen_i  ('0),
      .awsize_i (3'($clog2(AXI_DATA_W / 8))),
      .awburst_i(AXI_BURST_INCR),
      .awcache_i(4'b0011),
      .awprot_i (3'b000),
      .awlock_i (1'b0),
      .awqos_i  (4'b0000),
      .awvalid_i(1'b0),
      .awready_i(1'b0),
      .wdata_i  ('0),
      .wstrb_i  ('0),
      .wlast_i  (1'b0),
      .wvalid_i (1'b0),
      .wready_i (1'b0),
      .bid_i    ('0),
      .bresp_i  ('0),
      .bvalid_i (1'b0),
      .bready_i (1'b0),
      .arid_i   (ar.id),
      .araddr_i (ar.addr),
      .arlen_i  (ar.len),
      .arsize_i (ar.size),
      .arburst_i(AXI_BURST_INCR),
      .arcache_i(4'b0011),
      .arprot_i (3'b000),
      .arlock_i (1'b0),
      .arqos_i  (4'b0000),
      .arvalid_i(ar_valid_o),
      .arready_i(ar_ready_i),
      .rid_i    (r_id_i),
      .rdata_i  (r_data_i),
      .rresp_i  (r_resp_i),
      .rlast_i  (r_last_i),
      .rvalid_i (r_valid_i),
      .rready_i (r_ready_o)
  );

endmodule
