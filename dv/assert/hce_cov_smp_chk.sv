// hce_cov_smp_chk: test-plan cover point of a SAMPLE job whose coefficient write fails (cover
// property, bound into hce_bus_top; make coverage reads its count).
// Function : the engine never sees WRITE_BUS (the cluster's STATUS word is OK; the completion
//            writer turns a job's failed data write into WRITE_BUS), so the point is taken in
//            the bus domain: the queue manager's launches of SAMPLE jobs are kept by aclk job id
//            (queue and SQ index), and SAMPLE_ERRORS__WRITE_BUS is a released completion with
//            WRITE_BUS whose queue and SQ index match a launched SAMPLE job still kept.
// Latency  : sampled at the rising edge of clk_i (aclk); disabled in reset.
// Handshake: observes only.
/* verilator lint_off UNUSEDSIGNAL */
module hce_cov_smp_chk
  import hce_pkg::*;
#(
    parameter int unsigned WINDOW = 16,  // aclk job ids (DISPATCH_WINDOW)
    parameter int unsigned NUM_QUEUES = 8,
    localparam int unsigned QW = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1,
    localparam int unsigned IdW = $clog2(WINDOW)
) (
    input logic                 clk_i,        // aclk
    input logic                 rst_ni,       // reset, active low
    input logic                 launch_i,     // job command taken from the queue manager
    input hce_job_t             job_i,        // the command
    input logic                 ev_fire_i,    // completion released by the writer
    input logic        [QW-1:0] ev_queue_i,   // its queue
    input hce_status_e          ev_status_i,  // its status
    input logic        [  15:0] ev_sq_idx_i   // its SQ index
);

  logic [WINDOW-1:0] smp_q;  // job id holds a SAMPLE job
  logic [    QW-1:0] queue_q                             [WINDOW];
  logic [      15:0] sq_q                                [WINDOW];
  logic              hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      smp_q <= '0;
    end else if (launch_i && (32'(job_i.job_id) < WINDOW)) begin
      smp_q[job_i.job_id[IdW-1:0]] <= (job_i.desc.op == OP_SAMPLE);
    end
  end

  always_ff @(posedge clk_i) begin
    if (launch_i && (32'(job_i.job_id) < WINDOW)) begin
      queue_q[job_i.job_id[IdW-1:0]] <= job_i.queue[QW-1:0];
      sq_q[job_i.job_id[IdW-1:0]] <= job_i.sq_idx;
    end
  end

  always_comb begin
    hit = 1'b0;
    for (int unsigned j = 0; j < WINDOW; j++) begin
      hit = hit || (smp_q[j] && (queue_q[j] == ev_queue_i) && (sq_q[j] == ev_sq_idx_i));
    end
  end

  SAMPLE_ERRORS__WRITE_BUS :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      ev_fire_i && (ev_status_i == ST_WRITE_BUS) && hit);

endmodule
