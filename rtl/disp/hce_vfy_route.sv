// hce_vfy_route: the compare channels of the output arbiter and the routing of verified jobs'
//            words into them (eclk, build option VERIFY).
// Function : NUM_CH hce_vfy_cmp channels, each allocated by the dispatcher to one verified job
//            (alloc_*: channel, job id, the primary's and the copy's core and lane, time-out).
//            A cluster word whose job id is that of a busy channel goes to the channel's
//            primary side when it comes from the primary's core, to its copy side when from the
//            copy's core (cl_route_o; cl_route_ready_o is the side's ready); other words are
//            the arbiter's. Each channel's matched words leave on ch_*_o, one arbiter requester
//            per channel. Per core-lane: hold_o (the lane's side has no room for a burst: the
//            cluster starts no burst of that lane) and kill_o (end the lane's job, a pulse);
//            per channel: fault_valid_o with the lanes and the ST_FAULT detail.
// Latency  : routing is combinational (a word reaches its channel's FIFO in the cycle it is
//            offered); channel latencies as in hce_vfy_cmp.
// Handshake: cl_* observed valid/ready (the arbiter drives the cluster's ready); ch_* are
//            valid/ready; alloc_valid_i, kill_o and fault_valid_o are pulses.
module hce_vfy_route
  import hce_pkg::*;
  import hce_disp_pkg::*;
#(
    parameter int unsigned NUM_CORES = 4,
    parameter int unsigned NUM_CH    = NUM_CORES  // compare channels
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // Cluster output words (observed) and their routing
    input  logic           [NUM_CORES-1:0]            cl_valid_i,
    input  hce_out_word_t  [NUM_CORES-1:0]            cl_word_i,
    output logic           [NUM_CORES-1:0]            cl_route_o,        // word is a channel's
    output logic           [NUM_CORES-1:0]            cl_route_ready_o,  // its channel takes it
    // Channel allocation (dispatcher)
    input  logic                                      alloc_valid_i,
    input  hce_vfy_alloc_t                            alloc_i,
    output logic           [   NUM_CH-1:0]            busy_o,
    // Lane controls
    output logic           [NUM_CORES-1:0][LANES-1:0] hold_o,            // start no burst
    output logic           [NUM_CORES-1:0][LANES-1:0] kill_o,            // end the lane's job
    // Channel words to the arbiter
    output logic           [   NUM_CH-1:0]            ch_valid_o,
    input  logic           [   NUM_CH-1:0]            ch_ready_i,
    output hce_out_word_t  [   NUM_CH-1:0]            ch_word_o,
    // ST_FAULT ends
    output logic           [   NUM_CH-1:0]            fault_valid_o,
    output hce_vfy_fault_t [   NUM_CH-1:0]            fault_o
);

  if (NUM_CORES < 2 || NUM_CORES > MAX_CORES) begin : gen_err_cores
    $error("hce_vfy_route: VERIFY needs 2..4 cores (a copy never runs on its primary's core)");
  end
  if (NUM_CH < 1 || NUM_CH > (1 << VFY_CH_W)) begin : gen_err_ch
    $error("hce_vfy_route: NUM_CH must be 1..4");
  end

  // Channel records, loaded on allocation.
  hce_vfy_alloc_t [NUM_CH-1:0] rec_q;
  logic           [NUM_CH-1:0] ch_alloc;

  for (genvar k = 0; k < NUM_CH; k++) begin : gen_rec
    assign ch_alloc[k] = alloc_valid_i && (alloc_i.chan == VFY_CH_W'(k)) && !busy_o[k];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rec_q[k] <= '0;
      end else if (ch_alloc[k]) begin
        rec_q[k] <= alloc_i;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Routing: per core, which channel side (if any) owns its offered word. A job id belongs to
  // at most one busy channel and its two runs sit on two different cores, so at most one bit of
  // hit_prm[c] | hit_cpy[c] is set.
  // ---------------------------------------------------------------------------------------------
  logic            [NUM_CORES-1:0][NUM_CH-1:0] hit_prm;
  logic            [NUM_CORES-1:0][NUM_CH-1:0] hit_cpy;
  logic            [   NUM_CH-1:0]             prm_valid;
  logic            [   NUM_CH-1:0]             prm_ready;
  hce_out_word_t   [   NUM_CH-1:0]             prm_word;
  logic            [   NUM_CH-1:0]             cpy_valid;
  logic            [   NUM_CH-1:0]             cpy_ready;
  hce_out_word_t   [   NUM_CH-1:0]             cpy_word;
  logic            [   NUM_CH-1:0]             prm_room;
  logic            [   NUM_CH-1:0]             cpy_room;
  logic            [   NUM_CH-1:0]             kill_prm;
  logic            [   NUM_CH-1:0]             kill_cpy;
  hce_vfy_detail_t [   NUM_CH-1:0]             fault_det;

  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_hit
    for (genvar k = 0; k < NUM_CH; k++) begin : gen_ch
      assign hit_prm[c][k] = busy_o[k] && (rec_q[k].job_id == cl_word_i[c].job_id) &&
          (rec_q[k].prm_core == CORE_ID_W'(c));
      assign hit_cpy[c][k] = busy_o[k] && (rec_q[k].job_id == cl_word_i[c].job_id) &&
          (rec_q[k].cpy_core == CORE_ID_W'(c));
    end
    assign cl_route_o[c] = |(hit_prm[c] | hit_cpy[c]);
    assign cl_route_ready_o[c] = |((hit_prm[c] & prm_ready) | (hit_cpy[c] & cpy_ready));
  end

  // Each side takes the word of its run's core.
  for (genvar k = 0; k < NUM_CH; k++) begin : gen_side
    assign prm_word[k]  = cl_word_i[rec_q[k].prm_core];
    assign prm_valid[k] = cl_valid_i[rec_q[k].prm_core] && hit_prm[rec_q[k].prm_core][k];
    assign cpy_word[k]  = cl_word_i[rec_q[k].cpy_core];
    assign cpy_valid[k] = cl_valid_i[rec_q[k].cpy_core] && hit_cpy[rec_q[k].cpy_core][k];

    hce_vfy_cmp u_cmp (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .alloc_i       (ch_alloc[k]),
        .alloc_job_id_i(alloc_i.job_id),
        .alloc_tmo_i   (alloc_i.tmo),
        .busy_o        (busy_o[k]),
        .prm_valid_i   (prm_valid[k]),
        .prm_ready_o   (prm_ready[k]),
        .prm_word_i    (prm_word[k]),
        .prm_room_o    (prm_room[k]),
        .cpy_valid_i   (cpy_valid[k]),
        .cpy_ready_o   (cpy_ready[k]),
        .cpy_word_i    (cpy_word[k]),
        .cpy_room_o    (cpy_room[k]),
        .out_valid_o   (ch_valid_o[k]),
        .out_ready_i   (ch_ready_i[k]),
        .out_o         (ch_word_o[k]),
        .kill_prm_o    (kill_prm[k]),
        .kill_cpy_o    (kill_cpy[k]),
        .fault_valid_o (fault_valid_o[k]),
        .fault_detail_o(fault_det[k])
    );

    assign fault_o[k].prm_core = rec_q[k].prm_core;
    assign fault_o[k].prm_lane = rec_q[k].prm_lane;
    assign fault_o[k].cpy_core = rec_q[k].cpy_core;
    assign fault_o[k].cpy_lane = rec_q[k].cpy_lane;
    assign fault_o[k].detail   = fault_det[k];
  end

  // Lane controls: OR over the channels of the lanes they name.
  always_comb begin
    hold_o = '0;
    kill_o = '0;
    for (int unsigned k = 0; k < NUM_CH; k++) begin
      if (busy_o[k]) begin
        hold_o[rec_q[k].prm_core][rec_q[k].prm_lane] |= !prm_room[k];
        hold_o[rec_q[k].cpy_core][rec_q[k].cpy_lane] |= !cpy_room[k];
      end
      kill_o[rec_q[k].prm_core][rec_q[k].prm_lane] |= kill_prm[k];
      kill_o[rec_q[k].cpy_core][rec_q[k].cpy_lane] |= kill_cpy[k];
    end
  end

  // The records' channel and time-out fields are used at allocation only.
  logic unused_rec;
  assign unused_rec = ^rec_q;

endmodule
