// hce_eng_cmd_mux: engine commands into the job FIFO (aclk).
// Function : merges the queue manager's launched jobs and its engine-abort requests into one
//            stream of hce_eng_cmd_t for the job FIFO. An abort therefore reaches the
//            dispatcher after every job launched before it and finds each of them in the
//            window or on a core. An abort request has priority over a job offered in the
//            same cycle (the job waits; aborts are rare). A word offered to a full FIFO stays
//            chosen until it is taken, so the FIFO input is stable while stalled; it is offered
//            only while its source keeps its valid high.
// Latency  : combinational (the job FIFO registers the word).
// Handshake: job_*, abort_* and cmd_* are valid/ready.
module hce_eng_cmd_mux
  import hce_pkg::*;
  import hce_disp_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 8
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Launched jobs of the queue manager
    input  logic                          job_valid_i,
    output logic                          job_ready_o,
    input  hce_job_t                      job_i,
    // Engine-abort requests of the queue manager
    input  logic                          abort_valid_i,
    output logic                          abort_ready_o,
    input  logic         [NUM_QUEUES-1:0] abort_mask_i,
    // To the job FIFO
    output logic                          cmd_valid_o,
    input  logic                          cmd_ready_i,
    output hce_eng_cmd_t                  cmd_o
);

  if (NUM_QUEUES < 1 || NUM_QUEUES > MAX_QUEUES) begin : gen_err_queues
    $error("hce_eng_cmd_mux: NUM_QUEUES must be 1..8");
  end

  logic stall_q;  // a word was offered and not taken
  logic stall_abort_q;  // that word was an abort
  logic pick_abort;

  // A stalled word keeps its source; the word is offered only while that source still offers
  // it, so a source that dropped its valid is never pushed with a stale payload.
  assign pick_abort    = stall_q ? stall_abort_q : abort_valid_i;
  assign cmd_valid_o   = pick_abort ? abort_valid_i : job_valid_i;
  assign abort_ready_o = cmd_ready_i && pick_abort;
  assign job_ready_o   = cmd_ready_i && !pick_abort;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q       <= 1'b0;
      stall_abort_q <= 1'b0;
    end else begin
      stall_q       <= cmd_valid_o && !cmd_ready_i;
      stall_abort_q <= pick_abort;
    end
  end

  always_comb begin
    cmd_o      = '0;
    cmd_o.kind = pick_abort ? ENG_CMD_ABORT : ENG_CMD_JOB;
    if (pick_abort) begin
      cmd_o.abort_mask = MAX_QUEUES'(abort_mask_i);
    end else begin
      cmd_o.job = job_i;
    end
  end

endmodule
