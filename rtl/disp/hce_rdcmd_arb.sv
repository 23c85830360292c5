// hce_rdcmd_arb: read-command arbiter of the engine (eclk).
// Function : round robin among the clusters' read commands, one command per grant, into the
//            read-command FIFO, whose storage registers the granted command. Each command
//            carries its own stream id {core, lane}, so the order between clusters does not
//            matter; the order within one cluster is kept. A stalled offer keeps its grant
//            (only the held cluster may request), so the command offered to the FIFO stays
//            stable until it is taken, and the rotating priority moves past the cluster whose
//            command was taken.
// Latency  : combinational into the read-command FIFO; one command per cycle.
// Handshake: cl_* and out_* are valid/ready.
module hce_rdcmd_arb
  import hce_pkg::*;
#(
    parameter int unsigned NUM_CORES = 4
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Read commands of the clusters
    input  logic        [NUM_CORES-1:0] cl_valid_i,
    output logic        [NUM_CORES-1:0] cl_ready_o,
    input  hce_rd_cmd_t [NUM_CORES-1:0] cl_cmd_i,
    // To the read-command FIFO
    output logic                        out_valid_o,
    input  logic                        out_ready_i,
    output hce_rd_cmd_t                 out_o
);

  if (NUM_CORES < 1 || NUM_CORES > MAX_CORES) begin : gen_err_cores
    $error("hce_rdcmd_arb: NUM_CORES must be 1..4");
  end

  logic        mux_valid;
  hce_rd_cmd_t mux_cmd;
  logic        fifo_ready;

  if (NUM_CORES == 1) begin : gen_single
    assign mux_valid     = cl_valid_i[0];
    assign mux_cmd       = cl_cmd_i[0];
    assign cl_ready_o[0] = fifo_ready;
  end else begin : gen_rr
    localparam int unsigned IdxW = $clog2(NUM_CORES);
    logic [NUM_CORES-1:0] rr_req;
    logic [NUM_CORES-1:0] arb_gnt;
    logic [     IdxW-1:0] arb_idx;
    logic [NUM_CORES-1:0] hold_gnt_q;  // grant of a stalled offer, else zero

    // While an offer is stalled only its cluster requests: the arbiter's own grant is the held
    // one, nothing is pushed if that cluster drops its valid, and the priority moves past the
    // cluster whose command is taken.
    assign rr_req = (|hold_gnt_q) ? (cl_valid_i & hold_gnt_q) : cl_valid_i;

    hce_rr_arb #(
        .N(NUM_CORES)
    ) u_rr (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (rr_req),
        .accept_i (mux_valid && fifo_ready),
        .gnt_o    (arb_gnt),
        .gnt_idx_o(arb_idx)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hold_gnt_q <= '0;
      end else begin
        hold_gnt_q <= (mux_valid && !fifo_ready) ? arb_gnt : '0;
      end
    end

    assign mux_valid  = |arb_gnt;
    assign mux_cmd    = cl_cmd_i[arb_idx];
    assign cl_ready_o = arb_gnt & {NUM_CORES{fifo_ready}};
  end

  assign fifo_ready  = out_ready_i;
  assign out_valid_o = mux_valid;
  assign out_o       = mux_cmd;

endmodule
