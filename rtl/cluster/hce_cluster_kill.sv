// hce_cluster_kill: kill events of the two lanes of one core cluster.
// Function : registers the events that end a lane's job (abort, poisoned read data, state-bank
//            parity reports, an error of the chain or tree sequencer) and merges them with the
//            events that are registered at their source (a non-OK key-store answer, a zeroize
//            of the held key slot, a key beat with an uncorrectable word) and the restore
//            failure of the lane control; gives per lane whether an event is present and, by
//            priority (parity, restore, chain/tree sequencer, key, poison, abort), its status
//            and detail. The lane control decides whether the event still ends the job.
// Latency  : abort, poison, parity and sequencer errors act one cycle after their input.
// Handshake: none (pulses and levels).
module hce_cluster_kill
  import hce_pkg::*;
(
    input  logic                                     clk_i,                  // eclk
    input  logic                                     rst_ni,                 // active low
    // Event sources
    input  logic        [LANES-1:0]                  abort_i,                // ABORTED
    input  logic        [LANES-1:0]                  seq_ctrl_poison_i,      // poisoned
    input  logic        [LANES-1:0]                  seq_ctrl_bus_err_i,     // ... bus
    input  logic        [LANES-1:0]                  core_ctrl_par_err_i,    // parity error
    input  logic        [LANES-1:0][            1:0] core_ctrl_par_grp_i,    // ... halves
    input  logic        [LANES-1:0][STATE_IDX_W-1:0] core_ctrl_par_lane_i,   // ... bank lane
    input  logic        [LANES-1:0]                  core_ctrl_par_multi_i,  // ... multi
    input  logic        [LANES-1:0]                  cts_ctrl_err_i,         // sequencer error
    input  hce_status_e [LANES-1:0]                  cts_ctrl_err_status_i,  // ... status
    input  logic        [LANES-1:0][           15:0] cts_ctrl_err_detail_i,  // ... detail
    input  logic        [LANES-1:0]                  key_rsp_valid_i,        // key answer
    input  hce_status_e [LANES-1:0]                  key_rsp_status_i,       // ... status
    input  logic        [LANES-1:0]                  key_zeroized_i,         // slot zeroized
    input  logic        [LANES-1:0]                  key_ecc_i,              // key word ECC
    input  logic        [LANES-1:0]                  lane_ctx_err_i,         // restore failed
    input  hce_status_e [LANES-1:0]                  lane_ctx_status_i,      // ... status
    input  logic        [LANES-1:0][           15:0] lane_ctx_detail_i,      // ... detail
    // Merged events
    output logic        [LANES-1:0]                  kill_req_o,             // event present
    output hce_status_e [LANES-1:0]                  kill_status_o,          // ... status
    output logic        [LANES-1:0][           15:0] kill_detail_o,          // ... detail
    // Registered parity reports (to the status unit)
    output logic        [LANES-1:0]                  par_err_o,              // report
    output logic        [LANES-1:0][            1:0] par_grp_o,              // halves
    output logic        [LANES-1:0][STATE_IDX_W-1:0] par_lane_o,             // bank lane
    output logic        [LANES-1:0]                  par_multi_o             // 2+ groups
);

  logic [LANES-1:0] abort_q;
  logic [LANES-1:0] poison_q;
  logic [LANES-1:0] bus_err_q;
  logic [LANES-1:0] par_err_q;
  logic [LANES-1:0][1:0] par_grp_q;
  logic [LANES-1:0][STATE_IDX_W-1:0] par_lane_q;
  logic [LANES-1:0] par_multi_q;
  logic [LANES-1:0] cts_err_q;
  hce_status_e [LANES-1:0] cts_status_q;
  logic [LANES-1:0][15:0] cts_detail_q;
  logic [LANES-1:0] key_err;

  // Kill inputs are registered: they fan out to the sequencer, padding unit and core. A
  // poisoned beat is never forwarded, so the job cannot finish in the cycle this costs.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q     <= '0;
      poison_q    <= '0;
      bus_err_q   <= '0;
      par_err_q   <= '0;
      par_grp_q   <= '0;
      par_lane_q  <= '0;
      par_multi_q <= '0;
      cts_err_q   <= '0;
    end else begin
      abort_q     <= abort_i;
      poison_q    <= seq_ctrl_poison_i;
      bus_err_q   <= seq_ctrl_bus_err_i;
      par_err_q   <= core_ctrl_par_err_i;
      par_grp_q   <= core_ctrl_par_grp_i;
      par_lane_q  <= core_ctrl_par_lane_i;
      par_multi_q <= core_ctrl_par_multi_i;
      cts_err_q   <= cts_ctrl_err_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < LANES; l++) begin
      if (cts_ctrl_err_i[l]) begin
        cts_status_q[l] <= cts_ctrl_err_status_i[l];
        cts_detail_q[l] <= cts_ctrl_err_detail_i[l];
      end
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : gen_lane
    assign key_err[l] = (key_rsp_valid_i[l] && (key_rsp_status_i[l] != ST_OK)) ||
        key_zeroized_i[l] || key_ecc_i[l];
    assign kill_req_o[l] = abort_q[l] || poison_q[l] || par_err_q[l] || cts_err_q[l] ||
        key_err[l] || lane_ctx_err_i[l];

    always_comb begin
      kill_status_o[l] = ST_ABORTED;
      kill_detail_o[l] = '0;
      if (par_err_q[l]) begin
        kill_status_o[l] = ST_STATE_PARITY;  // ST_RETRY or ST_STATE_PARITY at the status load
      end else if (lane_ctx_err_i[l]) begin
        kill_status_o[l] = lane_ctx_status_i[l];
        kill_detail_o[l] = lane_ctx_detail_i[l];
      end else if (cts_err_q[l]) begin
        kill_status_o[l] = cts_status_q[l];
        kill_detail_o[l] = cts_detail_q[l];
      end else if (key_rsp_valid_i[l] && (key_rsp_status_i[l] != ST_OK)) begin
        kill_status_o[l] = key_rsp_status_i[l];
      end else if (key_zeroized_i[l]) begin
        kill_status_o[l] = ST_KEY_ZEROIZED;
      end else if (key_ecc_i[l]) begin
        kill_status_o[l] = ST_KEY_ECC;
      end else if (poison_q[l]) begin
        kill_status_o[l] = bus_err_q[l] ? ST_DATA_BUS : ST_DATA_ECC;
      end
    end
  end

  assign par_err_o   = par_err_q;
  assign par_grp_o   = par_grp_q;
  assign par_lane_o  = par_lane_q;
  assign par_multi_o = par_multi_q;

endmodule
