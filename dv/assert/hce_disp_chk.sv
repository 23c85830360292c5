// hce_disp_chk: engine front-end checker (concurrent SVA), bound into hce_eng_top.
// Function : job FIFO head: every job id is below DISPATCH_WINDOW. STATUS words reported by the
//            output arbiter: each names a window entry that may end (RUN, or STATUS with its
//            ST_ABORTED word sent). Window count equals the number of valid entries. Core job
//            offer: at most one core offered, held with a stable payload until taken. Lane
//            aborts only on lanes the dispatcher has assigned. RAS event collector: no event
//            lost at a full pending count.
// Latency  : properties sampled at the rising edge of clk_i; disabled in reset.
// Handshake: observes only.
module hce_disp_chk
  import hce_pkg::*;
#(
    parameter  int unsigned NUM_CORES       = 4,
    parameter  int unsigned DISPATCH_WINDOW = 16,
    localparam int unsigned WinCntW         = $clog2(DISPATCH_WINDOW + 1),
    localparam int unsigned CoreJobW        = $bits(hce_core_job_t)
) (
    input logic                                     clk_i,            // eclk
    input logic                                     rst_ni,           // reset, active low
    // Job FIFO head
    input logic                                     cmd_valid_i,      // command offered
    input logic                                     cmd_is_job_i,     // the command is a job
    input logic [          JOB_ID_W-1:0]            cmd_job_id_i,     // its job id
    // STATUS words that passed the output arbiter
    input logic                                     done_valid_i,     // STATUS word passed
    input logic [          JOB_ID_W-1:0]            done_job_id_i,    // its job id
    // Window state
    input logic [   DISPATCH_WINDOW-1:0]            win_valid_i,      // entry holds a job
    input logic [   DISPATCH_WINDOW-1:0]            win_endable_i,    // entry RUN or STATUS
    input logic [           WinCntW-1:0]            win_count_i,      // entries counted
    // Core job offer
    input logic [         NUM_CORES-1:0]            job_valid_i,      // offer per core
    input logic [         NUM_CORES-1:0]            job_ready_i,      // taken per core
    input logic [          CoreJobW-1:0]            job_i,            // shared payload
    // Lane assignment and lane abort
    input logic [         NUM_CORES-1:0][LANES-1:0] lane_assigned_i,  // dispatcher lanes
    input logic [         NUM_CORES-1:0][LANES-1:0] abort_i,          // lane abort pulses
    // RAS event collector
    input logic [hce_pkg::MAX_CORES+2:0]            ras_drop_i        // event lost, per source
);

  a_job_id_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cmd_valid_i && cmd_is_job_i |-> 32'(cmd_job_id_i) < DISPATCH_WINDOW)
  else $error("hce_disp_chk: job id %0d not below DISPATCH_WINDOW", cmd_job_id_i);

  // Window state widened to every job id, so that any id indexes it.
  logic [MAX_WINDOW-1:0] endable_all;
  assign endable_all = MAX_WINDOW'(win_endable_i);

  a_done_endable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   done_valid_i |->
                   (32'(done_job_id_i) < DISPATCH_WINDOW) && endable_all[done_job_id_i])
  else $error("hce_disp_chk: STATUS word for job id %0d, whose entry cannot end", done_job_id_i);

  a_win_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(win_count_i) == $countones(
      win_valid_i
  ))
  else $error("hce_disp_chk: window count differs from the valid entries");

  a_job_onehot0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(job_valid_i))
  else $error("hce_disp_chk: a job offered to more than one core");

  a_job_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (|(job_valid_i & ~job_ready_i)) |=>
                   (job_valid_i == $past(
      job_valid_i
  )) && $stable(
      job_i
  ))
  else $error("hce_disp_chk: core job offer changed before it was taken");

  a_abort_assigned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (abort_i & ~lane_assigned_i) == '0)
  else $error("hce_disp_chk: lane abort on a lane without a dispatcher job");

  a_ras_no_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ras_drop_i == '0)
  else $error("hce_disp_chk: RAS event lost at a full source FIFO");

endmodule
