// hce_eng_regs_tb: cocotb harness of the engine registers with the engine RAS event collector.
// Function : hce_ras_evt_arb's drop pulses feed hce_eng_regs' RAS_DROPPED counter as in
//            hce_eng_top; the event inputs, the collector's output, the CSR request and
//            response ports, the job events and the state shown by the read-only registers
//            (dispatcher, lanes, context and key slots) are plain vectors; every other input of
//            the registers is tied to zero. The DUTs stay in reset until rst_ni was seen low.
// Latency  : none added.
// Handshake: those of hce_eng_regs and hce_ras_evt_arb.
module hce_eng_regs_tb
  import hce_pkg::*;
#(
    parameter  int unsigned NUM_CORES = 4,
    parameter  bit          VERIFY    = 0,
    // hce_eng_regs' defaults of DISPATCH_WINDOW, NUM_CONTEXTS and NUM_KEYS
    localparam int unsigned Window    = 16,
    localparam int unsigned Contexts  = 64,
    localparam int unsigned Keys      = 16,
    localparam int unsigned WinCntW   = $clog2(Window + 1),
    localparam int unsigned NumSrc    = 4 * MAX_CORES + 5,
    localparam int unsigned EvtW      = $bits(hce_ecc_evt_t),
    localparam int unsigned RasW      = $bits(hce_ras_evt_t),
    localparam int unsigned VfyFaultW = $bits(hce_disp_pkg::hce_vfy_fault_t)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // CSR port
    input  logic                            req_valid_i,
    output logic                            req_ready_o,
    input  logic [$bits(hce_csr_req_t)-1:0] req_i,
    output logic                            rsp_valid_o,
    input  logic                            rsp_ready_i,
    output logic [$bits(hce_csr_rsp_t)-1:0] rsp_o,
    // Job events
    input  logic                            job_taken_i,
    input  logic                            job_aborted_i,
    input  logic                            done_valid_i,
    input  logic [                     7:0] done_status_i,
    // State shown by the read-only registers
    input  logic                            disp_idle_i,
    input  logic                            disp_issue_pending_i,
    input  logic                            disp_bad_job_id_i,
    input  logic [             WinCntW-1:0] disp_win_count_i,
    input  logic [              Window-1:0] disp_win_valid_i,
    input  logic [              Window-1:0] disp_win_running_i,
    input  logic [     NUM_CORES*LANES-1:0] disp_lane_assigned_i,
    input  logic [     NUM_CORES*LANES-1:0] cl_lane_busy_i,
    input  logic [     NUM_CORES*LANES-1:0] cl_lane_sha256_i,
    input  logic [            Contexts-1:0] ctx_slot_valid_i,
    input  logic [                Keys-1:0] key_slot_valid_i,
    input  logic [                Keys-1:0] key_slot_pending_i,
    // RAS event sources
    input  logic [      NUM_CORES*EvtW-1:0] par_evt_i,
    input  logic [                EvtW-1:0] ctx_evt_i,
    input  logic                            ctx_scrub_valid_i,
    input  logic [                    15:0] ctx_scrub_addr_i,
    input  logic                            retry_evt_valid_i,
    input  logic [                RasW-1:0] retry_evt_i,
    input  logic [                EvtW-1:0] key_evt_i,
    input  logic                            key_scrub_valid_i,
    input  logic [                    15:0] key_scrub_addr_i,
    input  logic [      NUM_CORES*EvtW-1:0] stack_evt_i,
    input  logic [           NUM_CORES-1:0] stack_scrub_valid_i,
    input  logic [        NUM_CORES*16-1:0] stack_scrub_addr_i,
    input  logic [      NUM_CORES*EvtW-1:0] mid_evt_i,
    // Idle clock gating
    input  logic [           NUM_CORES-1:0] cg_gated_i,
    // Compare-channel fault reports (VERIFY): hce_vfy_fault_t per channel
    input  logic [           NUM_CORES-1:0] vfy_fault_valid_i,
    input  logic [ NUM_CORES*VfyFaultW-1:0] vfy_fault_i,
    output logic                            cg_disable_o,
    // RAS event FIFO side
    output logic                            out_valid_o,
    input  logic                            out_ready_i,
    output logic [                RasW-1:0] out_o,
    output logic [              NumSrc-1:0] drop_o
);

  logic tb_rst_seen;
  logic dut_rst_n;
  initial tb_rst_seen = 1'b0;
  // A set-only flag of the testbench, not design logic.
  // verilator lint_off LATCH
  always @(rst_ni) if (!rst_ni) tb_rst_seen = 1'b1;
  // verilator lint_on LATCH
  assign dut_rst_n = rst_ni & tb_rst_seen;

  hce_ecc_evt_t [NUM_CORES-1:0]       par_evt;
  hce_ecc_evt_t [NUM_CORES-1:0]       stack_evt;
  hce_ecc_evt_t [NUM_CORES-1:0]       mid_evt;
  logic         [NUM_CORES-1:0][15:0] stack_addr;
  hce_ras_evt_t                       out_evt;

  assign par_evt    = par_evt_i;
  assign stack_evt  = stack_evt_i;
  assign mid_evt    = mid_evt_i;
  assign stack_addr = stack_scrub_addr_i;

  hce_ras_evt_arb #(
      .NUM_CORES(NUM_CORES)
  ) u_arb (
      .clk_i              (clk_i),
      .rst_ni             (dut_rst_n),
      .par_evt_i          (par_evt),
      .ctx_evt_i          (hce_ecc_evt_t'(ctx_evt_i)),
      .ctx_scrub_valid_i  (ctx_scrub_valid_i),
      .ctx_scrub_addr_i   (ctx_scrub_addr_i),
      .retry_evt_valid_i  (retry_evt_valid_i),
      .retry_evt_i        (hce_ras_evt_t'(retry_evt_i)),
      .key_evt_i          (hce_ecc_evt_t'(key_evt_i)),
      .key_scrub_valid_i  (key_scrub_valid_i),
      .key_scrub_addr_i   (key_scrub_addr_i),
      .stack_evt_i        (stack_evt),
      .stack_scrub_valid_i(stack_scrub_valid_i),
      .stack_scrub_addr_i (stack_addr),
      .mid_evt_i          (mid_evt),
      .out_valid_o        (out_valid_o),
      .out_ready_i        (out_ready_i),
      .out_o              (out_evt),
      .drop_o             (drop_o)
  );

  assign out_o = out_evt;

  hce_csr_rsp_t rsp;

  hce_eng_regs #(
      .NUM_CORES      (NUM_CORES),
      .DISPATCH_WINDOW(Window),
      .NUM_CONTEXTS   (Contexts),
      .NUM_KEYS       (Keys),
      .VERIFY         (VERIFY)
  ) u_regs (
      .clk_i               (clk_i),
      .rst_ni              (dut_rst_n),
      .req_valid_i         (req_valid_i),
      .req_ready_o         (req_ready_o),
      .req_i               (hce_csr_req_t'(req_i)),
      .rsp_valid_o         (rsp_valid_o),
      .rsp_ready_i         (rsp_ready_i),
      .rsp_o               (rsp),
      .disp_idle_i         (disp_idle_i),
      .disp_issue_pending_i(disp_issue_pending_i),
      .disp_win_count_i    (disp_win_count_i),
      .disp_win_valid_i    (disp_win_valid_i),
      .disp_win_running_i  (disp_win_running_i),
      .disp_lane_assigned_i(disp_lane_assigned_i),
      .disp_job_taken_i    (job_taken_i),
      .disp_job_aborted_i  (job_aborted_i),
      .disp_bad_job_id_i   (disp_bad_job_id_i),
      .arb_done_valid_i    (done_valid_i),
      .arb_done_status_i   (hce_status_e'(done_status_i)),
      .cl_lane_busy_i      (cl_lane_busy_i),
      .cl_lane_sha256_i    (cl_lane_sha256_i),
      .ras_drop_i          (drop_o),
      .par_inj_o           (),
      .par_inj_fired_i     ('0),
      .ctx_inj_o           (),
      .ctx_inj_fired_i     (1'b0),
      .key_inj_o           (),
      .key_inj_fired_i     (1'b0),
      .stack_inj_o         (),
      .stack_inj_fired_i   ('0),
      .mid_inj_o           (),
      .sinj_o              (),
      .vfy_fault_valid_i   (vfy_fault_valid_i),
      .vfy_fault_i         (vfy_fault_i),
      .mid_inj_fired_i     ('0),
      .scrub_o             (),
      .ctx_inval_valid_o   (),
      .ctx_inval_slot_o    (),
      .ctx_slot_valid_i    (ctx_slot_valid_i),
      .key_slot_valid_i    (key_slot_valid_i),
      .key_slot_pending_i  (key_slot_pending_i),
      .tree_limit_o        (),
      .cg_disable_o        (cg_disable_o),
      .cl_cg_gated_i       (cg_gated_i)
  );

  assign rsp_o = rsp;

endmodule
