// hce_eng_regs: engine-domain registers behind the CSR crossing (eclk).
// Function : answers the CSR requests that the CSR block forwards to the engine domain. The
//            registers at hce_pkg::ENG_REG_BASE + EREG_* show the dispatcher state (idle, issue
//            pending, discarded job id, window entries in use, which job ids are held and
//            running), the lane state of every core (busy, SHA-224/256 mode, assigned by the
//            dispatcher) and four event counters (jobs taken, STATUS words sent, jobs aborted
//            before they ran, state-bank parity events lost). Writes to a counter clear it;
//            writes to the other registers are ignored. Any other address (the key and context
//            registers among them: no key store or context store answers them) and any access
//            that is not 32-bit aligned answers SLVERR.
// Latency  : the response is registered, one cycle after the request; one request at a time.
// Handshake: req_* and rsp_* are valid/ready; the next request is taken after the response.
module hce_eng_regs
  import hce_pkg::*;
  import hce_disp_pkg::*;
#(
    parameter  int unsigned NUM_CORES       = 4,
    parameter  int unsigned DISPATCH_WINDOW = 16,
    parameter  int unsigned NUM_RAS_SRC     = 4,
    localparam int unsigned WinCntW         = $clog2(DISPATCH_WINDOW + 1)
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    // CSR requests and responses (through the CSR crossing)
    input  logic                                          req_valid_i,
    output logic                                          req_ready_o,
    input  hce_csr_req_t                                  req_i,
    output logic                                          rsp_valid_o,
    input  logic                                          rsp_ready_i,
    output hce_csr_rsp_t                                  rsp_o,
    // Dispatcher state and events
    input  logic                                          disp_idle_i,
    input  logic                                          disp_issue_pending_i,
    input  logic         [        WinCntW-1:0]            disp_win_count_i,
    input  logic         [DISPATCH_WINDOW-1:0]            disp_win_valid_i,
    input  logic         [DISPATCH_WINDOW-1:0]            disp_win_running_i,
    input  logic         [      NUM_CORES-1:0][LANES-1:0] disp_lane_assigned_i,
    input  logic                                          disp_job_taken_i,
    input  logic                                          disp_job_aborted_i,
    input  logic                                          disp_bad_job_id_i,
    // A STATUS word has passed the output arbiter
    input  logic                                          arb_done_valid_i,
    // Cluster lane state
    input  logic         [      NUM_CORES-1:0][LANES-1:0] cl_lane_busy_i,
    input  logic         [      NUM_CORES-1:0][LANES-1:0] cl_lane_sha256_i,
    // RAS events lost by the RAS event collector, one bit per source
    input  logic         [    NUM_RAS_SRC-1:0]            ras_drop_i
);

  if (NUM_CORES < 1 || NUM_CORES > MAX_CORES) begin : gen_err_cores
    $error("hce_eng_regs: NUM_CORES must be 1..4");
  end
  if (DISPATCH_WINDOW < 4 || DISPATCH_WINDOW > MAX_WINDOW) begin : gen_err_window
    $error("hce_eng_regs: DISPATCH_WINDOW must be 4..16");
  end
  if (NUM_RAS_SRC < 1 || NUM_RAS_SRC > 7) begin : gen_err_ras_src
    $error("hce_eng_regs: NUM_RAS_SRC must be 1..7");
  end

  // The engine registers sit in one 64-byte block at ENG_REG_BASE.
  localparam int unsigned OffW = 6;
  localparam logic [CSR_ADDR_W-1:0] EngBase = CSR_ADDR_W'(ENG_REG_BASE);

  typedef enum logic [3:0] {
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
    SEL_RAS_DROPPED
  } hce_ereg_sel_e;

  // ---------------------------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------------------------
  hce_ereg_sel_e            sel;
  logic          [OffW-1:0] req_off;
  logic                     req_in_block;

  assign req_off      = req_i.addr[OffW-1:0];
  assign req_in_block = (req_i.addr[CSR_ADDR_W-1:OffW] == EngBase[CSR_ADDR_W-1:OffW]);

  always_comb begin
    sel = SEL_NONE;
    if (req_in_block) begin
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
        default:            sel = SEL_NONE;
      endcase
    end
  end

  logic req_xfer;
  logic wr_xfer;

  assign req_ready_o = !rsp_valid_o;
  assign req_xfer    = req_valid_i && req_ready_o;
  assign wr_xfer     = req_xfer && req_i.write;

  // ---------------------------------------------------------------------------------------------
  // Event counters: a write clears; an event in the clearing cycle counts as the first
  // ---------------------------------------------------------------------------------------------
  logic [31:0] jobs_in_q;
  logic [31:0] jobs_done_q;
  logic [31:0] jobs_aborted_q;
  logic        clr_jobs_in;
  logic        clr_jobs_done;
  logic        clr_jobs_aborted;
  logic [31:0] ras_dropped_q;
  logic [ 2:0] ras_drop_cnt;  // events lost in this cycle
  logic        clr_ras_dropped;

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
      jobs_done_q <= 32'(arb_done_valid_i);
    end else if (arb_done_valid_i) begin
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
    for (int unsigned k = 0; k < NUM_RAS_SRC; k++) begin
      ras_drop_cnt = ras_drop_cnt + 3'(ras_drop_i[k]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ras_dropped_q <= '0;
    end else if (clr_ras_dropped) begin
      ras_dropped_q <= 32'(ras_drop_cnt);
    end else if (ras_drop_cnt != '0) begin
      ras_dropped_q <= ras_dropped_q + 32'(ras_drop_cnt);
    end
  end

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
      SEL_DISP_STATUS:   rdata = disp_status;
      SEL_LANE_BUSY:     rdata = 32'(cl_lane_busy_i);
      SEL_LANE_SHA256:   rdata = 32'(cl_lane_sha256_i);
      SEL_LANE_ASSIGNED: rdata = 32'(disp_lane_assigned_i);
      SEL_WIN_VALID:     rdata = 32'(disp_win_valid_i);
      SEL_WIN_RUNNING:   rdata = 32'(disp_win_running_i);
      SEL_JOBS_IN:       rdata = jobs_in_q;
      SEL_JOBS_DONE:     rdata = jobs_done_q;
      SEL_JOBS_ABORTED:  rdata = jobs_aborted_q;
      SEL_RAS_DROPPED:   rdata = ras_dropped_q;
      default:           rdata = '0;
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
      rsp_q.error <= (sel == SEL_NONE);
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o       = rsp_q;

endmodule
