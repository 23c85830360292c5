// hce_cluster_evt: kill events and status words of the two lanes of one cluster.
// Function : merges the events that end a lane's job (hce_cluster_kill: abort, poison,
//            parity, chain/tree sequencer, key store, and the lane's context errors: a failed
//            restore, a resident job on a kept context that does not match, a midstate that
//            fails its check), joins them across the two lanes of a paired tree, and gives
//            each lane's kill event while the job can still be ended. Holds each lane's status,
//            detail and retry bit (the first event sets the status) and the STATUS registers
//            with the parity-retry rule and parity event (hce_cluster_status).
// Latency  : kill_evt_o is combinational from the registered events and the lane state;
//            the STATUS word is registered one cycle after the grant.
// Handshake: valid/ready on each lane's STATUS register; the grant is combinational.
module hce_cluster_evt
  import hce_pkg::*;
  import hce_cluster_pkg::*;
(
    input  logic                                       clk_i,                    // eclk
    input  logic                                       rst_ni,                   // low
    // Event sources
    input  logic          [LANES-1:0]                  abort_i,                  // ABORTED
    input  logic          [LANES-1:0]                  seq_ctrl_poison_i,        // poisoned
    input  logic          [LANES-1:0]                  seq_ctrl_bus_err_i,       // ... bus
    input  logic          [LANES-1:0]                  core_ctrl_par_err_i,      // parity
    input  logic          [LANES-1:0][            1:0] core_ctrl_par_grp_i,      // halves
    input  logic          [LANES-1:0][STATE_IDX_W-1:0] core_ctrl_par_lane_i,     // lane
    input  logic          [LANES-1:0]                  core_ctrl_par_multi_i,    // multi
    input  logic          [LANES-1:0]                  cts_ctrl_err_i,           // error
    input  hce_status_e   [LANES-1:0]                  cts_ctrl_err_status_i,    // ... st
    input  logic          [LANES-1:0][           15:0] cts_ctrl_err_detail_i,    // ... det
    input  logic          [LANES-1:0]                  key_ctrl_rsp_valid_i,     // answer
    input  hce_status_e   [LANES-1:0]                  key_ctrl_rsp_status_i,    // ... st
    input  logic          [LANES-1:0]                  key_ctrl_zeroized_i,      // zeroize
    input  logic          [LANES-1:0]                  key_ctrl_ecc_i,           // key ECC
    // Save/restore engine
    input  logic          [LANES-1:0]                  ctx_lane_done_i,          // finished
    input  hce_ctx_res_e                               ctx_lane_res_i,           // result
    input  logic          [LANES-1:0]                  ctx_lane_lock_i,          // locked
    // Midstate check
    input  logic          [LANES-1:0]                  lane_mid_kill_i,          // fails
    input  logic          [LANES-1:0][           15:0] lane_mid_detail_i,        // ... det
    // Lane control
    input  logic          [LANES-1:0]                  lane_accept_i,            // new job
    input  logic                                       job_retry_i,              // its retry
    input  logic                                       dec_supported_i,          // runs here
    input  logic          [LANES-1:0]                  lane_busy_i,              // has job
    input  logic          [LANES-1:0]                  lane_absorb_i,            // LS_ABSORB
    input  logic          [LANES-1:0]                  lane_kill_i,              // killed
    input  logic          [LANES-1:0]                  lane_saved_i,             // saved
    input  logic          [LANES-1:0]                  lane_res_bad_i,           // bad kept
    input  logic          [LANES-1:0]                  lane_rst_done_i,          // restored
    input  logic                                       lane1_partner_i,          // lane 1 partners
    input  logic          [LANES-1:0][ CTX_SLOT_W-1:0] lane_slot_i,              // ctx slot
    input  logic          [LANES-1:0][   JOB_ID_W-1:0] lane_job_id_i,            // job id
    input  logic          [LANES-1:0]                  lane_status_req_i,        // to end
    output logic          [LANES-1:0]                  lane_status_gnt_o,        // loaded
    output logic          [LANES-1:0]                  kill_evt_o,               // job ends
    // Parity event and status words to the output mux, one register per lane
    output hce_ecc_evt_t                               par_evt_o,                // event
    output logic          [LANES-1:0]                  ctrl_out_status_valid_o,  // offered
    input  logic          [LANES-1:0]                  out_ctrl_status_ready_i,  // taken
    output hce_out_word_t [LANES-1:0]                  ctrl_out_status_o         // words
);

  logic [LANES-1:0] retry_q;  // the job's retry bit

  logic [LANES-1:0] ctx_err;
  hce_status_e [LANES-1:0] ctx_status;
  logic [LANES-1:0][15:0] ctx_detail;
  logic [LANES-1:0] kill_req;
  hce_status_e [LANES-1:0] kill_status;
  logic [LANES-1:0][15:0] kill_detail;
  logic [LANES-1:0] kill_req_j;  // kill requests joined across a paired tree's lanes
  hce_status_e [LANES-1:0] kill_status_j;
  logic [LANES-1:0][15:0] kill_detail_j;
  logic [LANES-1:0] par_err_q;
  logic [LANES-1:0][1:0] par_grp_q;
  logic [LANES-1:0][STATE_IDX_W-1:0] par_lane_q;
  logic [LANES-1:0] par_multi_q;
  hce_status_e [LANES-1:0] status_q;
  logic [LANES-1:0][15:0] detail_q;

  // -----------------------------------------------------------------------------------------
  // Kill events (the first one sets the status)
  // -----------------------------------------------------------------------------------------
  for (genvar l = 0; l < LANES; l++) begin : gen_ctx_err
    // A restore that failed, or a resident job whose kept context does not match.
    // A midstate that fails its check ends the job in LS_PASS with the same priority.
    assign ctx_err[l] = lane_mid_kill_i[l] || (lane_absorb_i[l] && (lane_res_bad_i[l] ||
        (ctx_lane_done_i[l] && !lane_rst_done_i[l] && (ctx_lane_res_i != CTX_RES_OK))));
    assign ctx_status[l] = lane_mid_kill_i[l] ? ST_STATE_PARITY :
        (!lane_res_bad_i[l] && (ctx_lane_res_i == CTX_RES_ECC)) ? ST_CTX_ECC : ST_CTX_INVALID;
    assign ctx_detail[l] = lane_mid_kill_i[l] ? lane_mid_detail_i[l] : 16'(lane_slot_i[l]);
  end

  hce_cluster_kill u_kill (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .abort_i              (abort_i),
      .seq_ctrl_poison_i    (seq_ctrl_poison_i),
      .seq_ctrl_bus_err_i   (seq_ctrl_bus_err_i),
      .core_ctrl_par_err_i  (core_ctrl_par_err_i),
      .core_ctrl_par_grp_i  (core_ctrl_par_grp_i),
      .core_ctrl_par_lane_i (core_ctrl_par_lane_i),
      .core_ctrl_par_multi_i(core_ctrl_par_multi_i),
      .cts_ctrl_err_i       (cts_ctrl_err_i),
      .cts_ctrl_err_status_i(cts_ctrl_err_status_i),
      .cts_ctrl_err_detail_i(cts_ctrl_err_detail_i),
      .key_rsp_valid_i      (key_ctrl_rsp_valid_i),
      .key_rsp_status_i     (key_ctrl_rsp_status_i),
      .key_zeroized_i       (key_ctrl_zeroized_i),
      .key_ecc_i            (key_ctrl_ecc_i),
      .lane_ctx_err_i       (ctx_err),
      .lane_ctx_status_i    (ctx_status),
      .lane_ctx_detail_i    (ctx_detail),
      .kill_req_o           (kill_req),
      .kill_status_o        (kill_status),
      .kill_detail_o        (kill_detail),
      .par_err_o            (par_err_q),
      .par_grp_o            (par_grp_q),
      .par_lane_o           (par_lane_q),
      .par_multi_o          (par_multi_q)
  );

  // An event ends the job until its STATUS word is loaded; after the job's last DATA word it
  // only changes the status. One registered in the cycle the STATUS word is loaded comes too
  // late. A save past its first write is not stopped (the slot would hold two contexts), and
  // a saved job completes. The term has no input from the output channel, so out_ready_i
  // never reaches the padding unit, the sequencer or the core through a kill. An abort in the
  // cycle a lane accepts a job ends that job: the lane had no other job left.
  // A paired tree's lanes end together: an event of either lane ends both, with the owner's
  // status if it has one, else the partner's (a parity error in lane 1's half, say).
  always_comb begin
    kill_req_j    = kill_req;
    kill_status_j = kill_status;
    kill_detail_j = kill_detail;
    if (lane1_partner_i && lane_busy_i[1]) begin
      kill_req_j = {LANES{kill_req != '0}};
      if (!kill_req[0]) begin
        kill_status_j[0] = kill_status[1];
        kill_detail_j[0] = kill_detail[1];
      end
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : gen_kill
    assign kill_evt_o[l] = !lane_kill_i[l] && lane_busy_i[l] && !lane_saved_i[l] &&
        !ctx_lane_lock_i[l] && kill_req_j[l];
  end

  // Status and retry bit of each lane.
  for (genvar l = 0; l < LANES; l++) begin : gen_status
    always_ff @(posedge clk_i) begin
      if (lane_accept_i[l]) begin
        retry_q[l]  <= job_retry_i;
        status_q[l] <= dec_supported_i ? ST_OK : ST_UNSUPPORTED;
        detail_q[l] <= '0;
      end else if (kill_evt_o[l]) begin
        status_q[l] <= kill_status_j[l];
        detail_q[l] <= kill_detail_j[l];
      end
    end
  end

  // -----------------------------------------------------------------------------------------
  // Status words, parity-retry rule and parity event
  // -----------------------------------------------------------------------------------------
  hce_cluster_status u_status (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .lane_accept_i          (lane_accept_i),
      .lane_busy_i            (lane_busy_i),
      .lane_retry_i           (retry_q),
      .lane_job_id_i          (lane_job_id_i),
      .lane_status_i          (status_q),
      .lane_detail_i          (detail_q),
      .lane_status_req_i      (lane_status_req_i),
      .lane_status_gnt_o      (lane_status_gnt_o),
      .par_err_i              (par_err_q),
      .par_grp_i              (par_grp_q),
      .par_lane_i             (par_lane_q),
      .par_multi_i            (par_multi_q),
      .par_evt_o              (par_evt_o),
      .ctrl_out_status_valid_o(ctrl_out_status_valid_o),
      .out_ctrl_status_ready_i(out_ctrl_status_ready_i),
      .ctrl_out_status_o      (ctrl_out_status_o)
  );

endmodule
