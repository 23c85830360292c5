// hce_cluster_out: output mux and output register of one core cluster.
// Function : loads the output register from one of four sources: the squeeze unit's DATA
//            words, the tree sequencer's words (spill bursts, the one-leaf root) and the two
//            lanes' STATUS registers; routes squeeze words of fb commands to the chain or tree
//            sequencer of their lane instead; drops the squeeze words of a killed lane (the tree
//            sequencer's words are never dropped). An open arbiter burst (DATA words up to
//            burst_end) is continued only by words of its own job and source or closed by its
//            job's STATUS word, so two jobs or sources never interleave inside a burst.
//            out_hold_i[l] (recomputation: the lane's compare FIFO has no room for a burst)
//            keeps a word of lane l from starting a burst (a DATA burst, a spill burst of the
//            lane-0 tree sequencer or a STATUS word outside a burst); an open burst goes on.
// Latency  : out_o is registered (one cycle from a source's word).
// Handshake: valid/ready on every source and on out; the select is one-hot and never depends
//            on out_ready_i beyond the register's own free condition.
module hce_cluster_out
  import hce_pkg::*;
(
    input  logic                          clk_i,                  // eclk
    input  logic                          rst_ni,                 // active low
    // Squeeze unit
    input  logic                          sqz_out_valid,          // word offered
    output logic                          sqz_out_ready,          // word taken
    input  hce_out_word_t                 sqz_out_word,           // DATA word
    input  logic                          sqz_out_fb,             // ... of an fb command
    input  logic          [LANE_ID_W-1:0] sqz_out_lane,           // ... its lane
    input  logic                          ctrl_out_sqz_drop,      // killed lane's word
    // Feedback to the lanes' chain and tree sequencers
    output logic          [    LANES-1:0] fb_cts_valid,           // word offered
    input  logic          [    LANES-1:0] cts_fb_ready,           // word taken
    // Tree sequencer
    input  logic                          cts_out_valid,          // word offered
    output logic                          cts_out_ready,          // word taken
    input  hce_out_word_t                 cts_out_word,           // spill or root word
    // STATUS registers
    input  logic          [    LANES-1:0] ctrl_out_status_valid,  // word offered
    output logic          [    LANES-1:0] out_ctrl_status_ready,  // word taken
    input  hce_out_word_t [    LANES-1:0] ctrl_out_status,        // STATUS words
    // Recomputation: start no burst of the lane (zero without the option)
    input  logic          [    LANES-1:0] out_hold_i,             // lane's compare FIFO full
    // Output register
    output logic                          out_valid_o,            // word offered
    input  logic                          out_ready_i,            // word taken
    output hce_out_word_t                 out_o                   // DATA or STATUS
);

  typedef enum logic {
    OUT_SRC_SQZ = 1'b0,
    OUT_SRC_CTS = 1'b1
  } hce_out_src_e;

  logic                         out_valid_q;
  hce_out_word_t                out_word_q;
  logic                         out_free;
  logic                         burst_open_q;
  logic          [JOB_ID_W-1:0] burst_job_q;
  hce_out_src_e                 burst_src_q;
  logic                         sqz_data;
  logic                         sqz_ok;
  logic                         cts_ok;
  logic          [   LANES-1:0] status_ok;
  hce_out_word_t                status_word;
  logic          [   LANES-1:0] pick_status;
  logic                         pick_sqz;
  logic                         pick_cts;

  assign out_free = !out_valid_q || out_ready_i;
  assign sqz_data = sqz_out_valid && !sqz_out_fb && !ctrl_out_sqz_drop;
  assign sqz_ok = sqz_data &&
      (!burst_open_q || ((burst_src_q == OUT_SRC_SQZ) && (sqz_out_word.job_id == burst_job_q))) &&
      (burst_open_q || !out_hold_i[sqz_out_lane]);
  // The tree sequencer's words are never dropped: a spill burst it has started is passed
  // whole even after a kill, so its spill count and the write DMA's stay equal.
  assign cts_ok = cts_out_valid && (!burst_open_q || (burst_src_q == OUT_SRC_CTS)) &&
      (burst_open_q || !out_hold_i[0]);
  for (genvar l = 0; l < LANES; l++) begin : gen_status_ok
    assign status_ok[l] = ctrl_out_status_valid[l] &&
        (!burst_open_q || (ctrl_out_status[l].job_id == burst_job_q)) &&
        (burst_open_q || !out_hold_i[l]);
  end
  // A STATUS word goes first (lane 0, then lane 1): it either closes its own job's burst or
  // starts no burst; then the tree sequencer's burst, then the squeeze word.
  assign pick_status[0] = out_free && status_ok[0];
  assign pick_status[1] = out_free && status_ok[1] && !status_ok[0];
  assign pick_cts = out_free && cts_ok && (status_ok == '0);
  assign pick_sqz = out_free && sqz_ok && (status_ok == '0) && !cts_ok;
  assign status_word = status_ok[0] ? ctrl_out_status[0] : ctrl_out_status[1];

  // Feedback words go to the chain or tree sequencer of their lane (the squeeze command's).
  for (genvar l = 0; l < LANES; l++) begin : gen_fb
    assign fb_cts_valid[l] = sqz_out_valid && sqz_out_fb && !ctrl_out_sqz_drop &&
        (sqz_out_lane == LANE_ID_W'(l));
  end

  assign sqz_out_ready = ctrl_out_sqz_drop || pick_sqz ||
      (sqz_out_fb && cts_fb_ready[sqz_out_lane]);
  assign cts_out_ready = pick_cts;
  assign out_ctrl_status_ready = pick_status;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      burst_open_q <= 1'b0;
    end else begin
      if ((pick_status != '0) || pick_sqz || pick_cts) begin
        out_valid_q <= 1'b1;
      end else if (out_ready_i) begin
        out_valid_q <= 1'b0;
      end
      if (pick_status != '0) begin
        burst_open_q <= 1'b0;
      end else if (pick_cts) begin
        burst_open_q <= !cts_out_word.burst_end;
      end else if (pick_sqz) begin
        burst_open_q <= !sqz_out_word.burst_end;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick_status != '0) begin
      out_word_q <= status_word;
    end else if (pick_cts) begin
      out_word_q  <= cts_out_word;
      burst_job_q <= cts_out_word.job_id;
      burst_src_q <= OUT_SRC_CTS;
    end else if (pick_sqz) begin
      out_word_q  <= sqz_out_word;
      burst_job_q <= sqz_out_word.job_id;
      burst_src_q <= OUT_SRC_SQZ;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_o       = out_word_q;

endmodule
