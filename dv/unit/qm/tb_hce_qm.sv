// tb_hce_qm: test harness of hce_qm.
// Function : passes every port of hce_qm through under its own name; the per-queue arrays of
//            queues (qcfg_i, sq_head_o, inflight_o, cq_tail_i) are packed here so that the
//            testbench drives and samples flat vectors.
// Latency  : none (wiring only).
// Handshake: that of hce_qm.
module tb_hce_qm
  import hce_pkg::*;
#(
    parameter int unsigned NUM_QUEUES         = 8,
    parameter int unsigned NUM_CONTEXTS       = 64,
    parameter int unsigned NUM_KEYS           = 16,
    parameter int unsigned AXI_DATA_W         = 128,
    parameter int unsigned PREFETCH_PER_QUEUE = 4,
    parameter int unsigned DISPATCH_WINDOW    = 16,
    parameter bit          VERIFY             = 0
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  hce_qcfg_t       [NUM_QUEUES-1:0]                 qcfg_i,
    input  hce_vfy_cfg_t                                     vfy_cfg_i,
    input  logic            [NUM_QUEUES-1:0]                 sq_tail_wr_i,
    input  logic            [NUM_QUEUES-1:0]                 cq_head_wr_i,
    input  logic            [NUM_QUEUES-1:0]                 restart_i,
    input  logic            [NUM_QUEUES-1:0]                 abort_i,
    input  logic                                             eng_enable_i,
    output logic            [NUM_QUEUES-1:0][RING_IDX_W-1:0] sq_head_o,
    output logic            [NUM_QUEUES-1:0]                 halted_o,
    output logic            [NUM_QUEUES-1:0][           7:0] inflight_o,
    output logic                                             idle_o,
    output logic                                             desc_ar_valid_o,
    input  logic                                             desc_ar_ready_i,
    output hce_axi_ax_t                                      desc_ar_o,
    input  logic                                             desc_r_valid_i,
    output logic                                             desc_r_ready_o,
    input  hce_axi_r_t                                       desc_r_i,
    input  logic            [AXI_DATA_W-1:0]                 desc_r_data_i,
    output logic                                             job_valid_o,
    input  logic                                             job_ready_i,
    output hce_job_t                                         job_o,
    output logic                                             jt_wr_valid_o,
    output logic            [  JOB_ID_W-1:0]                 jt_wr_job_id_o,
    output hce_jt_entry_t                                    jt_wr_entry_o,
    output logic                                             dcpl_valid_o,
    input  logic                                             dcpl_ready_i,
    output hce_direct_cpl_t                                  dcpl_o,
    input  logic                                             cw_job_free_valid_i,
    input  logic            [  JOB_ID_W-1:0]                 cw_job_free_id_i,
    input  logic                                             cw_cpl_done_valid_i,
    input  logic            [     QID_W-1:0]                 cw_cpl_done_queue_i,
    input  logic                                             cw_err_valid_i,
    input  logic            [     QID_W-1:0]                 cw_err_queue_i,
    input  logic                                             cw_halt_valid_i,
    input  logic            [     QID_W-1:0]                 cw_halt_queue_i,
    input  logic            [NUM_QUEUES-1:0][RING_IDX_W-1:0] cq_tail_i,
    output logic                                             eng_abort_valid_o,
    input  logic                                             eng_abort_ready_i,
    output logic            [NUM_QUEUES-1:0]                 eng_abort_mask_o,
    output hce_ecc_evt_t                                     evt_o,
    input  hce_ecc_inj_t                                     inj_i,
    output logic                                             inj_fired_o,
    input  hce_scrub_ctrl_t                                  scrub_i,
    output logic                                             scrub_uncorr_o,
    output logic            [          15:0]                 scrub_uncorr_addr_o
);

  hce_qcfg_t                  qcfg_u    [NUM_QUEUES];
  logic      [RING_IDX_W-1:0] sq_head_u [NUM_QUEUES];
  logic      [           7:0] inflight_u[NUM_QUEUES];
  logic      [RING_IDX_W-1:0] cq_tail_u [NUM_QUEUES];

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : gen_queue
    assign qcfg_u[q]     = qcfg_i[q];
    assign sq_head_o[q]  = sq_head_u[q];
    assign inflight_o[q] = inflight_u[q];
    assign cq_tail_u[q]  = cq_tail_i[q];
  end

  hce_qm #(
      .NUM_QUEUES        (NUM_QUEUES),
      .NUM_CONTEXTS      (NUM_CONTEXTS),
      .NUM_KEYS          (NUM_KEYS),
      .AXI_DATA_W        (AXI_DATA_W),
      .PREFETCH_PER_QUEUE(PREFETCH_PER_QUEUE),
      .DISPATCH_WINDOW   (DISPATCH_WINDOW),
      .VERIFY            (VERIFY)
  ) u_qm (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .qcfg_i             (qcfg_u),
      .vfy_cfg_i          (vfy_cfg_i),
      .sq_tail_wr_i       (sq_tail_wr_i),
      .cq_head_wr_i       (cq_head_wr_i),
      .restart_i          (restart_i),
      .abort_i            (abort_i),
      .eng_enable_i       (eng_enable_i),
      .sq_head_o          (sq_head_u),
      .halted_o           (halted_o),
      .inflight_o         (inflight_u),
      .idle_o             (idle_o),
      .desc_ar_valid_o    (desc_ar_valid_o),
      .desc_ar_ready_i    (desc_ar_ready_i),
      .desc_ar_o          (desc_ar_o),
      .desc_r_valid_i     (desc_r_valid_i),
      .desc_r_ready_o     (desc_r_ready_o),
      .desc_r_i           (desc_r_i),
      .desc_r_data_i      (desc_r_data_i),
      .job_valid_o        (job_valid_o),
      .job_ready_i        (job_ready_i),
      .job_o              (job_o),
      .jt_wr_valid_o      (jt_wr_valid_o),
      .jt_wr_job_id_o     (jt_wr_job_id_o),
      .jt_wr_entry_o      (jt_wr_entry_o),
      .dcpl_valid_o       (dcpl_valid_o),
      .dcpl_ready_i       (dcpl_ready_i),
      .dcpl_o             (dcpl_o),
      .cw_job_free_valid_i(cw_job_free_valid_i),
      .cw_job_free_id_i   (cw_job_free_id_i),
      .cw_cpl_done_valid_i(cw_cpl_done_valid_i),
      .cw_cpl_done_queue_i(cw_cpl_done_queue_i),
      .cw_err_valid_i     (cw_err_valid_i),
      .cw_err_queue_i     (cw_err_queue_i),
      .cw_halt_valid_i    (cw_halt_valid_i),
      .cw_halt_queue_i    (cw_halt_queue_i),
      .cq_tail_i          (cq_tail_u),
      .eng_abort_valid_o  (eng_abort_valid_o),
      .eng_abort_ready_i  (eng_abort_ready_i),
      .eng_abort_mask_o   (eng_abort_mask_o),
      .evt_o              (evt_o),
      .inj_i              (inj_i),
      .inj_fired_o        (inj_fired_o),
      .scrub_i            (scrub_i),
      .scrub_uncorr_o     (scrub_uncorr_o),
      .scrub_uncorr_addr_o(scrub_uncorr_addr_o),
      .inl_valid_i        (1'b0),
      .inl_ready_o        (),
      .inl_weight_i       ('0),
      .inl_queue_i        ('0),
      .inl_pkt_i          ('0),
      .inl_out_len_i      ('0),
      .inl_desc_i         ('0),
      .jt_wr_inl_o        (),
      .jt_wr_pkt_o        ()
  );

endmodule
