// hce_cluster_msk: masked-job flag and entropy time-out of one core cluster (MASKED_KECCAK).
// Function : holds the masked flag of lane 0's job (Keccak-family jobs run on lane 0 only),
//            loaded when a job is accepted on lane 0, and gives it to the core command
//            (cmd_masked_o; the core reads it with each command it accepts and keeps it for the
//            job at the Keccak CORE_INIT). Counts the eclk cycles in which lane 0's masked job
//            waits for PRNG bits (the core's rnd_wait_i: a masked start or N cycle without a
//            fresh window); when the count reaches ent_timeout_i (0: never) it raises one
//            ST_ENTROPY_TIMEOUT error on lane 0 (merged into the lane's sequencer error input,
//            which the kill unit registers) and pulses tmo_o. The count restarts with every job
//            accepted on lane 0, so the time-out is per job, over all its waits.
// Latency  : cmd_masked_o one cycle after the accept; the error in the cycle the count
//            reaches the time-out.
// Handshake: none (levels and pulses).
module hce_cluster_msk
  import hce_pkg::*;
#(
    parameter bit MASKED_KECCAK = 0  // the core's masked Keccak option
) (
    input  logic                              clk_i,             // eclk (cluster clock)
    input  logic                              rst_ni,            // eclk reset, active low
    // Job accept
    input  logic                              job_accept_i,      // a job is taken
    input  logic        [LANE_ID_W-1:0]       job_lane_i,        // ... on this lane
    input  logic                              job_masked_i,      // ... with the masked flag
    // Core command flag and wait
    output logic                              cmd_masked_o,      // lane 0's job is masked
    input  logic                              rnd_wait_i,        // core waits for the PRNG
    input  logic        [         31:0]       ent_timeout_i,     // EREG_ENT_TIMEOUT, 0: none
    output logic                              tmo_o,             // time-out (pulse)
    // Sequencer errors, lane 0 merged with the time-out
    input  logic        [    LANES-1:0]       cts_err_i,         // sequencer error
    input  hce_status_e [    LANES-1:0]       cts_err_status_i,  // ... status
    input  logic        [    LANES-1:0][15:0] cts_err_detail_i,  // ... detail
    output logic        [    LANES-1:0]       err_o,             // merged error
    output hce_status_e [    LANES-1:0]       err_status_o,      // ... status
    output logic        [    LANES-1:0][15:0] err_detail_o       // ... detail
);

  if (MASKED_KECCAK) begin : gen_masked
    logic        masked_q;
    logic [31:0] wait_q;
    logic        fired_q;
    logic        lane0_accept;
    logic        tmo;

    assign lane0_accept = job_accept_i && (job_lane_i == '0);
    assign tmo = rnd_wait_i && masked_q && !fired_q && (ent_timeout_i != '0) &&
        ((wait_q + 32'd1) >= ent_timeout_i);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        masked_q <= 1'b0;
        wait_q   <= '0;
        fired_q  <= 1'b0;
      end else if (lane0_accept) begin
        masked_q <= job_masked_i;
        wait_q   <= '0;
        fired_q  <= 1'b0;
      end else begin
        if (rnd_wait_i && (wait_q != '1)) begin
          wait_q <= wait_q + 32'd1;
        end
        if (tmo) begin
          fired_q <= 1'b1;
        end
      end
    end

    assign cmd_masked_o = masked_q;
    assign tmo_o = tmo;

    // A sequencer error of lane 0 in the same cycle wins (masked CHAIN and TREE jobs are not
    // accepted by this release's descriptor check, so the two do not meet).
    always_comb begin
      err_o        = cts_err_i;
      err_status_o = cts_err_status_i;
      err_detail_o = cts_err_detail_i;
      if (tmo && !cts_err_i[0]) begin
        err_o[0]        = 1'b1;
        err_status_o[0] = ST_ENTROPY_TIMEOUT;
        err_detail_o[0] = '0;
      end
    end
  end else begin : gen_plain
    logic unused_plain;
    assign unused_plain = ^{clk_i, rst_ni, job_accept_i, job_lane_i, job_masked_i, rnd_wait_i,
                           ent_timeout_i};
    assign cmd_masked_o = 1'b0;
    assign tmo_o = 1'b0;
    assign err_o = cts_err_i;
    assign err_status_o = cts_err_status_i;
    assign err_detail_o = cts_err_detail_i;
  end

endmodule
