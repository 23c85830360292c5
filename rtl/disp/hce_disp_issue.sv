// hce_disp_issue: issue register and lane records of the dispatcher (eclk).
// Function : holds the chosen core job and offers it to its core (one valid per core, shared
//            payload) until the cluster takes it. Keeps per core-lane the dispatcher's lane
//            assignment (set when a job is loaded for that lane, cleared when its STATUS word
//            has passed the output arbiter) and whether the lane's job is of the SHA-224/256
//            class. The assignment covers the cycles before the cluster's lane_busy rises and
//            after its STATUS word has left; with the class record it tells the selection which
//            lanes are pair targets.
//            VERIFY: a verified job is loaded as its primary; when the primary's core has taken
//            it, the register holds the copy (role COPY, the copy's core and lane, peer the
//            primary's stream, no residency) and offers it VFY_LAG cycles after that take at
//            the earliest, so the two runs never start in one cycle. The entry counts as taken
//            (accept_ent_o) with the copy; the register loads no other job in between.
// Latency  : the job is offered in the cycle after it is loaded; records change at the edge.
// Handshake: job_* valid/ready; fill_i and release_i are pulses.
module hce_disp_issue
  import hce_pkg::*;
  import hce_disp_pkg::*;
#(
    parameter int unsigned NUM_CORES = 4,
    parameter int unsigned DISPATCH_WINDOW = 16,
    parameter bit VERIFY = 0,  // recomputation: the copy follows the primary
    localparam int unsigned CoreIdxW = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // Decision of the selection
    input  logic                                           fill_i,
    input  logic          [       CoreIdxW-1:0]            fill_core_i,
    input  logic          [      NUM_CORES-1:0][LANES-1:0] fill_tgt_i,
    input  logic                                           fill_pairs_i,
    input  hce_core_job_t                                  fill_job_i,
    input  logic                                           fill_vfy_i,       // job is verified
    input  logic          [       CoreIdxW-1:0]            fill_cpy_core_i,  // its copy's core
    input  logic          [      LANE_ID_W-1:0]            fill_cpy_lane_i,  // ... and lane
    // Lanes whose job ended (its STATUS word passed the output arbiter)
    input  logic          [      NUM_CORES-1:0][LANES-1:0] release_i,
    // Core jobs to the clusters
    output logic          [      NUM_CORES-1:0]            job_valid_o,
    input  logic          [      NUM_CORES-1:0]            job_ready_i,
    output hce_core_job_t                                  job_o,
    // The offered job was taken (one-hot entry), the register may load in this cycle
    output logic          [DISPATCH_WINDOW-1:0]            accept_ent_o,
    output logic                                           iss_free_o,
    output logic                                           iss_valid_o,
    // Lane records
    output logic          [      NUM_CORES-1:0][LANES-1:0] lane_assigned_o,
    output logic          [      NUM_CORES-1:0][LANES-1:0] lane_pairs_o
);

  if (NUM_CORES < 1 || NUM_CORES > MAX_CORES) begin : gen_err_cores
    $error("hce_disp_issue: NUM_CORES must be 1..4");
  end
  if (DISPATCH_WINDOW < 4 || DISPATCH_WINDOW > MAX_WINDOW) begin : gen_err_window
    $error("hce_disp_issue: DISPATCH_WINDOW must be 4..16");
  end

  localparam int unsigned LagW = $clog2(VFY_LAG + 1);

  logic                         iss_valid_q;
  logic          [CoreIdxW-1:0] iss_core_q;
  hce_core_job_t                iss_job_q;
  logic                         iss_accept;
  logic                         iss_offer;  // valid, and a copy's lag has run out
  logic                         iss_cpy_next;  // the register holds a primary whose copy follows
  logic                         iss_to_cpy;  // the primary is taken: load the copy

  assign iss_accept = iss_offer && job_ready_i[iss_core_q];
  assign iss_to_cpy = iss_accept && iss_cpy_next;
  assign iss_free_o = !iss_valid_q || (iss_accept && !iss_cpy_next);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iss_valid_q <= 1'b0;
    end else if (fill_i || iss_accept) begin
      iss_valid_q <= fill_i || iss_to_cpy;
    end
  end

  if (VERIFY) begin : gen_vfy
    logic                 cpy_next_q;
    logic [ CoreIdxW-1:0] cpy_core_q;
    logic [LANE_ID_W-1:0] cpy_lane_q;
    logic [     LagW-1:0] lag_q;  // cycles until the copy may be offered

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cpy_next_q <= 1'b0;
        lag_q      <= '0;
      end else begin
        if (fill_i) begin
          cpy_next_q <= fill_vfy_i;
        end else if (iss_to_cpy) begin
          cpy_next_q <= 1'b0;
        end
        if (iss_to_cpy) begin
          lag_q <= LagW'(VFY_LAG - 1);
        end else if (lag_q != '0) begin
          lag_q <= lag_q - 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (fill_i) begin
        cpy_core_q <= fill_cpy_core_i;
        cpy_lane_q <= fill_cpy_lane_i;
      end
    end

    // The copy: the primary's job on the copy's lane; both runs restore from the store.
    always_ff @(posedge clk_i) begin
      if (fill_i) begin
        iss_core_q <= fill_core_i;
        iss_job_q  <= fill_job_i;
      end else if (iss_to_cpy) begin
        iss_core_q             <= cpy_core_q;
        iss_job_q.lane         <= cpy_lane_q;
        iss_job_q.vfy_role     <= VFY_ROLE_COPY;
        iss_job_q.vfy_peer     <= {CORE_ID_W'(iss_core_q), iss_job_q.lane};
        iss_job_q.ctx_resident <= 1'b0;
      end
    end

    assign iss_cpy_next = cpy_next_q;
    assign iss_offer    = iss_valid_q && (lag_q == '0);
  end else begin : gen_no_vfy
    logic unused_vfy;
    assign unused_vfy = ^{fill_vfy_i, fill_cpy_core_i, fill_cpy_lane_i};

    always_ff @(posedge clk_i) begin
      if (fill_i) begin
        iss_core_q <= fill_core_i;
        iss_job_q  <= fill_job_i;
      end
    end

    assign iss_cpy_next = 1'b0;
    assign iss_offer    = iss_valid_q;
  end

  always_comb begin
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      job_valid_o[c] = iss_offer && (iss_core_q == CoreIdxW'(c));
    end
    // A verified job's entry counts as taken when its copy is taken.
    for (int unsigned i = 0; i < DISPATCH_WINDOW; i++) begin
      accept_ent_o[i] = iss_accept && !iss_cpy_next && (32'(iss_job_q.job_id) == i);
    end
  end
  assign job_o       = iss_job_q;
  assign iss_valid_o = iss_valid_q;

  // Lane records. A target is free (unassigned, not busy), so a lane is never set and released
  // in the same cycle. A job of another class takes lane 0 of an idle core and is recorded on
  // lane 0 only; its class bit is clear, so lane 1 is no pair target beside it.
  logic [NUM_CORES-1:0][LANES-1:0] lane_assigned_q;
  logic [NUM_CORES-1:0][LANES-1:0] lane_pairs_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_assigned_q <= '0;
      lane_pairs_q    <= '0;
    end else begin
      lane_assigned_q <= (lane_assigned_q & ~release_i) | fill_tgt_i;
      for (int unsigned c = 0; c < NUM_CORES; c++) begin
        for (int unsigned l = 0; l < LANES; l++) begin
          if (fill_tgt_i[c][l]) lane_pairs_q[c][l] <= fill_pairs_i;
        end
      end
    end
  end

  assign lane_assigned_o = lane_assigned_q;
  assign lane_pairs_o    = lane_pairs_q;

endmodule
