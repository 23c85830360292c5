// hce_cluster_grant: padding starts and pass grants of the running lanes of one cluster.
// Function : a lane in LS_START (key answer in, HMAC outer pass) or in LS_PASS with a pass
//            descriptor offered asks for a padding start once its previous block is captured
//            and its words are all written; the lowest such lane is granted, ahead of the
//            accept cycle's start of a HASH job (the padding unit takes one start per cycle).
//            A bb_patch pass starts no padding and is granted once the previous block is
//            captured. Gives the padding start and framing, the key FETCH of a MAC prefix and
//            the pass ready, and runs the midstate check of PASS_INIT_MID passes
//            (hce_cluster_mid): a pass whose midstate fails its check once is taken as a
//            restore pass (pass_eff_o); a second failure or two groups end the job.
// Latency  : grants, the padding start and pass_eff_o are combinational from the lane state,
//            the padding unit's idle and the offered pass; mid_evt_o as hce_cluster_mid.
// Handshake: the pass descriptor is taken (valid/ready) in the cycle pass_gnt_o is high.
module hce_cluster_grant
  import hce_pkg::*;
  import hce_cluster_pkg::*;
(
    input  logic                                       clk_i,                  // eclk
    input  logic                                       rst_ni,                 // active low
    // Lane control
    input  logic          [LANES-1:0]                  lane_accept_i,          // new job
    input  logic          [LANES-1:0]                  lane_start_i,           // in LS_START
    input  logic          [LANES-1:0]                  lane_in_pass_i,         // in LS_PASS
    input  logic          [LANES-1:0]                  lane_kill_i,            // job killed
    input  logic          [LANES-1:0]                  lane_key_wait_i,        // key answer due
    input  logic          [LANES-1:0]                  lane_sqz_job_i,         // squeeze part
    input  logic          [LANES-1:0]                  lane_kill_evt_i,        // kill event
    input  hce_pad_job_t  [LANES-1:0]                  lane_late_job_i,        // later framing
    // Accept-cycle start of a job
    input  logic                                       dec_pad_start_i,        // starts padding
    input  logic          [LANES-1:0]                  own_accept_i,           // the job's lane
    input  hce_pad_job_t                               dec_pad_job_i,          // its framing
    // Padding unit and issue unit
    input  logic          [LANES-1:0]                  pad_ctrl_idle_i,        // written
    input  logic          [LANES-1:0]                  lane_untaken_i,         // not captured
    output logic          [LANES-1:0]                  ctrl_pad_start_o,       // starts
    output hce_pad_job_t                               ctrl_pad_job_o,         // framing
    output logic          [LANES-1:0]                  ctrl_key_fetch_o,       // FETCH
    // Pass descriptors of the chain and tree sequencer
    input  logic          [LANES-1:0]                  cts_ctrl_pass_valid_i,  // pass
    input  hce_cts_pass_t [LANES-1:0]                  cts_ctrl_pass_i,        // ... it
    // Core midstate parity report (registered levels) and the midstate event
    input  logic          [LANES-1:0]                  core_ctrl_mid_bad_i,    // error
    input  logic          [LANES-1:0]                  core_ctrl_mid_multi_i,  // 2+ groups
    input  logic          [LANES-1:0][            1:0] core_ctrl_mid_grp_i,    // halves
    input  logic          [LANES-1:0][STATE_IDX_W-1:0] core_ctrl_mid_word_i,   // word
    output hce_ecc_evt_t                               mid_evt_o,              // event
    // Grants and the pass as the lane takes it
    output logic          [LANES-1:0]                  start_gnt_o,            // LS_START go
    output logic          [LANES-1:0]                  pass_gnt_o,             // pass taken
    output logic                                       late_busy_o,            // a lane wants
    output hce_cts_pass_t [LANES-1:0]                  pass_eff_o,             // descriptor
    output logic          [LANES-1:0]                  mid_kill_o,             // STATE_PARITY
    output logic          [LANES-1:0][           15:0] mid_detail_o            // ... detail
);

  logic [LANES-1:0] start_want;
  logic [LANES-1:0] pass_want;
  logic [LANES-1:0] pass_dir;
  logic [LANES-1:0] late_want;
  logic [LANES-1:0] late_gnt;
  logic [LANES-1:0] pass_mid;  // a PASS_INIT_MID descriptor is offered to the lane
  logic [LANES-1:0] mid_reload;  // ... taken as a restore pass

  // -----------------------------------------------------------------------------------------
  // Padding starts of running lanes: after the key answer (MAC), the HMAC outer pass and each
  // CHAIN/TREE pass. The lane's previous block must be captured and its words all written.
  // -----------------------------------------------------------------------------------------
  for (genvar l = 0; l < LANES; l++) begin : gen_late
    assign start_want[l] = lane_start_i[l] && !lane_kill_i[l] && !lane_key_wait_i[l] &&
        !lane_sqz_job_i[l] && pad_ctrl_idle_i[l] && !lane_untaken_i[l];
    assign pass_want[l] = lane_in_pass_i[l] && !lane_kill_i[l] && cts_ctrl_pass_valid_i[l] &&
        !cts_ctrl_pass_i[l].bb_patch && pad_ctrl_idle_i[l] && !lane_untaken_i[l] &&
        !mid_kill_o[l];
    // A bb_patch pass starts no padding: it is taken once the previous block is captured (so
    // its CORE_INIT, which applies the pass's counter, has run).
    assign pass_dir[l] = lane_in_pass_i[l] && !lane_kill_i[l] && cts_ctrl_pass_valid_i[l] &&
        cts_ctrl_pass_i[l].bb_patch && !lane_untaken_i[l] && !mid_kill_o[l];
  end

  // Lane 0 first: the lowest lane that wants a start.
  assign late_want = start_want | pass_want;
  assign late_busy_o = (late_want != '0);
  assign late_gnt = late_want & (~late_want + LANES'(1));
  assign start_gnt_o = late_gnt & start_want;
  assign pass_gnt_o = (late_gnt & pass_want) | pass_dir;

  assign ctrl_pad_start_o = late_busy_o ? late_gnt : (dec_pad_start_i ? own_accept_i : '0);
  assign ctrl_pad_job_o = late_gnt[0] ? lane_late_job_i[0] : late_gnt[1] ? lane_late_job_i[1] :
      dec_pad_job_i;

  // FETCH before each key prefix: the first MAC part's ipad or KMAC block, the outer opad.
  for (genvar l = 0; l < LANES; l++) begin : gen_fetch
    assign ctrl_key_fetch_o[l] = start_gnt_o[l] && (lane_late_job_i[l].mac != PAD_MAC_NONE);
  end

  // -----------------------------------------------------------------------------------------
  // Midstate check of PASS_INIT_MID passes: a pass whose midstate fails its parity check once
  // is taken as a restore pass (pass_eff_o); a second failure or two groups end the job.
  // -----------------------------------------------------------------------------------------
  for (genvar l = 0; l < LANES; l++) begin : gen_mid
    assign pass_mid[l] = lane_in_pass_i[l] && !lane_kill_i[l] && cts_ctrl_pass_valid_i[l] &&
        (cts_ctrl_pass_i[l].init == PASS_INIT_MID);
    always_comb begin
      pass_eff_o[l] = cts_ctrl_pass_i[l];
      if (mid_reload[l]) begin
        pass_eff_o[l].init = PASS_INIT_RESTORE;
      end
    end
  end

  hce_cluster_mid u_mid (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .lane_accept_i   (lane_accept_i),
      .lane_pass_mid_i (pass_mid),
      .lane_pass_gnt_i (pass_gnt_o),
      .lane_kill_evt_i (lane_kill_evt_i),
      .core_mid_bad_i  (core_ctrl_mid_bad_i),
      .core_mid_multi_i(core_ctrl_mid_multi_i),
      .core_mid_grp_i  (core_ctrl_mid_grp_i),
      .core_mid_word_i (core_ctrl_mid_word_i),
      .reload_o        (mid_reload),
      .kill_o          (mid_kill_o),
      .detail_o        (mid_detail_o),
      .mid_evt_o       (mid_evt_o)
  );

endmodule
