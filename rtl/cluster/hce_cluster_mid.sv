// hce_cluster_mid: midstate check of the CHAIN/TREE passes of one cluster's two lanes.
// Function : a pass that would start from the core's midstate store (PASS_INIT_MID) is judged
//            on the core's registered midstate parity report of its lane in the cycle the lane
//            would take it: clean, it runs as offered; one group in error and no reload yet
//            in the job, reload_o asks the lane to take it as PASS_INIT_RESTORE (the restore
//            from the context store rewrites the store) and a corrected event follows; two or
//            more groups or a second error in the job: kill_o ends the job ST_STATE_PARITY with
//            detail_o (halves, lowest word, DET_PAR_MID_BIT) and an uncorrectable event
//            follows. A bb_patch step (direct chain feedback) is reloaded like any other: its
//            CORE_INIT patches the block buffer from the previous step's output before the
//            restore rewrites H and the state. Events leave mid_evt_o lane 0 first.
// Latency  : reload_o, kill_o and detail_o are combinational from the registered report and
//            the offered pass; mid_evt_o two cycles after the pass grant or the kill.
// Handshake: none (levels and pulses).
module hce_cluster_mid
  import hce_pkg::*;
(
    input  logic                                      clk_i,             // eclk
    input  logic                                      rst_ni,            // active low
    // Lane control
    input  logic         [LANES-1:0]                  lane_accept_i,     // new job
    input  logic         [LANES-1:0]                  lane_pass_mid_i,   // PASS_INIT_MID offered
    input  logic         [LANES-1:0]                  lane_pass_gnt_i,   // pass taken
    input  logic         [LANES-1:0]                  lane_kill_evt_i,   // job killed
    // Core midstate parity report (registered levels)
    input  logic         [LANES-1:0]                  core_mid_bad_i,    // group in error
    input  logic         [LANES-1:0]                  core_mid_multi_i,  // two or more
    input  logic         [LANES-1:0][            1:0] core_mid_grp_i,    // halves
    input  logic         [LANES-1:0][STATE_IDX_W-1:0] core_mid_word_i,   // lowest word
    // Decisions
    output logic         [LANES-1:0]                  reload_o,          // take as a restore
    output logic         [LANES-1:0]                  kill_o,            // end STATE_PARITY
    output logic         [LANES-1:0][           15:0] detail_o,          // ... its detail
    // Midstate parity event
    output hce_ecc_evt_t                              mid_evt_o          // to the RAS collector
);

  logic [LANES-1:0] fixed_q;  // a reload was spent in this job
  logic [LANES-1:0] bad;
  logic [LANES-1:0] pend_q;  // event waiting for the output register
  logic [LANES-1:0] pend_corr_q;  // ... corrected (else uncorrectable)
  logic [LANES-1:0][15:0] pend_addr_q;
  logic [LANES-1:0] evt_new;
  logic [LANES-1:0] single;  // one group, first error of the job
  logic [LANES-1:0] evt_out;

  for (genvar l = 0; l < LANES; l++) begin : gen_lane
    assign bad[l] = lane_pass_mid_i[l] && core_mid_bad_i[l];
    // A reload at a bb_patch step keeps the step's feedback: the lane's CORE_INIT (without
    // mid) applies the patch from H or the Keccak state in its start cycle, and the restore
    // writes H, the state and the midstate store only once the core is idle after it.
    assign single[l] = !core_mid_multi_i[l] && !fixed_q[l];
    assign reload_o[l] = bad[l] && single[l];
    assign kill_o[l] = bad[l] && !single[l];

    always_comb begin
      detail_o[l] = '0;
      detail_o[l][DET_PAR_GRP_LSB+:2] = core_mid_grp_i[l];
      detail_o[l][DET_PAR_LANE_LSB+:STATE_IDX_W] = core_mid_word_i[l];
      detail_o[l][DET_PAR_MID_BIT] = 1'b1;
    end

    // A reload happens when the pass is taken; a kill when the lane control acts on it.
    assign evt_new[l] = (lane_pass_gnt_i[l] && reload_o[l]) || (lane_kill_evt_i[l] && kill_o[l]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fixed_q[l] <= 1'b0;
        pend_q[l]  <= 1'b0;
      end else begin
        if (lane_accept_i[l]) begin
          fixed_q[l] <= 1'b0;
        end else if (lane_pass_gnt_i[l] && reload_o[l]) begin
          fixed_q[l] <= 1'b1;
        end
        // An event of a lane comes at most once per pass, many cycles apart: the pending
        // register is free again when the next one arrives.
        if (evt_new[l]) begin
          pend_q[l] <= 1'b1;
        end else if (evt_out[l]) begin
          pend_q[l] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (evt_new[l]) begin
        pend_corr_q[l] <= reload_o[l];
        pend_addr_q[l] <= 16'(core_mid_word_i[l]);
      end
    end
  end

  // Lane 0's event first, lane 1's in the next cycle when both are pending.
  assign evt_out[0] = pend_q[0];
  assign evt_out[1] = pend_q[1] && !pend_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mid_evt_o <= '0;
    end else begin
      mid_evt_o.corr   <= (evt_out[0] && pend_corr_q[0]) || (evt_out[1] && pend_corr_q[1]);
      mid_evt_o.uncorr <= (evt_out[0] && !pend_corr_q[0]) || (evt_out[1] && !pend_corr_q[1]);
      mid_evt_o.addr   <= evt_out[0] ? pend_addr_q[0] : evt_out[1] ? pend_addr_q[1] : '0;
    end
  end

  if (LANES != 2) begin : gen_lanes_err
    $error("hce_cluster_mid: two lanes per cluster are assumed");
  end

endmodule
