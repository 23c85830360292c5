// hce_cluster_status: status words, parity-retry rule and parity event of one cluster.
// Function : one STATUS register per lane, loaded when the lane control asks and the register
//            is free or being taken. Counts the state-bank parity reports of each lane's
//            attempt (from acceptance until the STATUS load, including reports that arrive
//            after the kill) and applies the retry rule at the load: a lane whose job was
//            killed by parity ends ST_RETRY when the attempt saw exactly one report of one
//            group and its retry bit is clear, else ST_STATE_PARITY; detail [1:0] the halves of
//            all reports, [12:8] the bank lane of the first, [15] one report of one group.
//            Every job that saw a report and does not end ST_RETRY sends one par_evt_o record
//            with uncorr set (lane 0 first when both lanes load together).
// Latency  : the STATUS word is registered (one cycle after the grant); par_evt_o two cycles
//            after the load.
// Handshake: valid/ready on each lane's status register; the grant is combinational from the
//            request and the register's state.
module hce_cluster_status
  import hce_pkg::*;
(
    input  logic                                       clk_i,                    // eclk
    input  logic                                       rst_ni,                   // active low
    // Lane control
    input  logic          [LANES-1:0]                  lane_accept_i,            // new job
    input  logic          [LANES-1:0]                  lane_busy_i,              // has a job
    input  logic          [LANES-1:0]                  lane_retry_i,             // retry bit
    input  logic          [LANES-1:0][   JOB_ID_W-1:0] lane_job_id_i,            // job id
    input  hce_status_e   [LANES-1:0]                  lane_status_i,            // status
    input  logic          [LANES-1:0][           15:0] lane_detail_i,            // detail
    input  logic          [LANES-1:0]                  lane_status_req_i,        // ready to end
    output logic          [LANES-1:0]                  lane_status_gnt_o,        // loaded
    // Parity reports (registered copies of the core's)
    input  logic          [LANES-1:0]                  par_err_i,                // report
    input  logic          [LANES-1:0][            1:0] par_grp_i,                // halves
    input  logic          [LANES-1:0][STATE_IDX_W-1:0] par_lane_i,               // bank lane
    input  logic          [LANES-1:0]                  par_multi_i,              // 2+ groups
    output hce_ecc_evt_t                               par_evt_o,                // event
    // Status words to the output mux
    output logic          [LANES-1:0]                  ctrl_out_status_valid_o,  // offered
    input  logic          [LANES-1:0]                  out_ctrl_status_ready_i,  // taken
    output hce_out_word_t [LANES-1:0]                  ctrl_out_status_o         // words
);

  localparam int unsigned PAR_CNT_W = 2;  // parity reports of an attempt: 0, 1, 2 or more

  logic [LANES-1:0][PAR_CNT_W-1:0] par_cnt_q;
  logic [LANES-1:0][1:0] par_acc_q;
  logic [LANES-1:0][STATE_IDX_W-1:0] par_first_q;
  logic [LANES-1:0] par_single_q;
  logic [LANES-1:0] par_evt_pend_q;
  logic [LANES-1:0] par_single;
  logic [LANES-1:0] par_final_retry;
  logic [LANES-1:0] status_valid_q;
  hce_out_word_t [LANES-1:0] status_word_q;
  logic [LANES-1:0] status_gnt;
  hce_status_e [LANES-1:0] final_status;
  logic [LANES-1:0][15:0] final_detail;

  // -----------------------------------------------------------------------------------------
  // Parity reports of the attempt and the parity-retry rule
  // -----------------------------------------------------------------------------------------
  // Every report from acceptance until the STATUS word loads counts, including those that
  // arrive after the kill (the core's report pipeline still holds them). The core reports per
  // job lane, so a report never names the wrong job.
  for (genvar l = 0; l < LANES; l++) begin : gen_par
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        par_cnt_q[l] <= '0;
      end else if (lane_accept_i[l]) begin
        par_cnt_q[l] <= '0;
      end else if (par_err_i[l] && lane_busy_i[l] && (par_cnt_q[l] != '1)) begin
        par_cnt_q[l] <= par_cnt_q[l] + 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (lane_accept_i[l]) begin
        par_acc_q[l]    <= '0;
        par_first_q[l]  <= '0;
        par_single_q[l] <= 1'b0;
      end else if (par_err_i[l] && lane_busy_i[l]) begin
        par_acc_q[l] <= par_acc_q[l] | par_grp_i[l];
        if (par_cnt_q[l] == '0) begin
          par_first_q[l]  <= par_lane_i[l];
          par_single_q[l] <= !par_multi_i[l];
        end
      end
    end

    assign par_single[l] = (par_cnt_q[l] == PAR_CNT_W'(1)) && par_single_q[l];
    assign par_final_retry[l] = par_single[l] && !lane_retry_i[l];

    // Status and detail at the STATUS load.
    always_comb begin
      final_status[l] = lane_status_i[l];
      final_detail[l] = lane_detail_i[l];
      // A midstate end (DET_PAR_MID_BIT, hce_cluster_mid) keeps its own status and detail.
      if ((lane_status_i[l] == ST_STATE_PARITY) && !lane_detail_i[l][DET_PAR_MID_BIT]) begin
        final_status[l] = par_final_retry[l] ? ST_RETRY : ST_STATE_PARITY;
        final_detail[l] = '0;
        final_detail[l][DET_PAR_GRP_LSB+:2] = par_acc_q[l];
        final_detail[l][DET_PAR_LANE_LSB+:STATE_IDX_W] = par_first_q[l];
        final_detail[l][DET_PAR_SINGLE_BIT] = par_single[l];
      end
    end

    // One uncorrectable event per job that saw a report and does not end ST_RETRY.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        par_evt_pend_q[l] <= 1'b0;
      end else if (status_gnt[l] && (par_cnt_q[l] != '0) && (final_status[l] != ST_RETRY)) begin
        par_evt_pend_q[l] <= 1'b1;
      end else if ((l == 0) || !par_evt_pend_q[0]) begin
        par_evt_pend_q[l] <= 1'b0;
      end
    end
  end

  // Parity event: lane 0's record first, lane 1's in the next cycle when both are pending.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      par_evt_o <= '0;
    end else begin
      par_evt_o.corr <= 1'b0;
      par_evt_o.uncorr <= par_evt_pend_q != '0;
      par_evt_o.addr   <= par_evt_pend_q[0] ? 16'(par_first_q[0]) :
          par_evt_pend_q[1] ? 16'(par_first_q[1]) : '0;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Status word registers, one per lane
  // -----------------------------------------------------------------------------------------
  // Each lane loads its own register, so a STATUS word that waits for another job's burst to
  // close never blocks the STATUS word of that burst's job (which closes it). A lane loads its
  // register when it is free or being taken; the lane leaves its job in the load cycle.
  for (genvar l = 0; l < LANES; l++) begin : gen_status
    assign status_gnt[l] = lane_status_req_i[l] &&
        (!status_valid_q[l] || out_ctrl_status_ready_i[l]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        status_valid_q[l] <= 1'b0;
      end else if (status_gnt[l]) begin
        status_valid_q[l] <= 1'b1;
      end else if (out_ctrl_status_ready_i[l]) begin
        status_valid_q[l] <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (status_gnt[l]) begin
        status_word_q[l]           <= '0;
        status_word_q[l].kind      <= OUT_STATUS;
        status_word_q[l].job_id    <= lane_job_id_i[l];
        status_word_q[l].burst_end <= 1'b1;
        status_word_q[l].status    <= final_status[l];
        status_word_q[l].detail    <= final_detail[l];
      end
    end
  end

  assign ctrl_out_status_valid_o = status_valid_q;
  assign ctrl_out_status_o       = status_word_q;

  assign lane_status_gnt_o       = status_gnt;

endmodule
