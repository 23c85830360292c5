// tb_hce_disp: test harness of the dispatcher with the output arbiter and stand-in clusters.
// Function : hce_dispatcher and hce_out_arb as in hce_eng_top; per core a stand-in cluster that
//            takes jobs by the cluster's lane rules (SHA-224/256 on either lane beside another
//            one, every other job on lane 0 of an idle core), ends a lane's job when the test
//            asks (end_*) or on a lane abort (ST_ABORTED), and sends the STATUS word through its
//            output register; the lane is busy until that word has been taken. The command and
//            the offered job are flat fields for the test; hce_disp_chk checks every cycle.
//            VERIFY: the dispatcher and the arbiter with the option (compare channels), the
//            command's recomputation stamp from cmd_vfy_*, the taken run's role on acc_role_o.
// Latency  : a lane's STATUS word is offered in the cycle after its end.
// Handshake: cmd_* and out_* valid/ready; end_valid_i and ctx_inval_valid_i are pulses,
//            ctx_slot_valid_i a level.
module tb_hce_disp
  import hce_pkg::*;
  import hce_disp_pkg::*;
#(
    parameter  int unsigned NUM_CORES       = 4,
    parameter  int unsigned NUM_QUEUES      = 8,
    parameter  int unsigned DISPATCH_WINDOW = 16,
    parameter  int unsigned NUM_CONTEXTS    = 64,
    parameter  bit          VERIFY          = 0,
    localparam int unsigned NumTgt          = NUM_CORES * LANES,
    localparam int unsigned TgtW            = $clog2(NumTgt)
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    // Engine command fields
    input  logic                                          cmd_valid_i,
    output logic                                          cmd_ready_o,
    input  logic                                          cmd_abort_i,
    input  logic         [  MAX_QUEUES-1:0]               cmd_abort_mask_i,
    input  logic         [    JOB_ID_W-1:0]               cmd_job_id_i,
    input  logic         [       QID_W-1:0]               cmd_queue_i,
    input  logic         [             7:0]               cmd_op_i,
    input  logic         [             3:0]               cmd_alg_i,
    input  logic         [             5:0]               cmd_flags_i,
    input  logic         [             7:0]               cmd_ctx_slot_i,
    input  logic         [            31:0]               cmd_src_len_i,
    input  logic                                          cmd_vfy_i,
    input  logic                                          cmd_vfy_mode_i,
    input  logic         [             1:0]               cmd_vfy_core_i,
    // Offer accepted by a stand-in cluster
    output logic                                          acc_valid_o,
    output logic         [        TgtW-1:0]               acc_tgt_o,
    output logic         [    JOB_ID_W-1:0]               acc_job_id_o,
    output logic                                          acc_retry_o,
    output logic                                          acc_resident_o,
    output logic         [             1:0]               acc_role_o,
    // Lane state of the stand-in clusters
    output logic         [      NumTgt-1:0]               lane_busy_o,
    output logic         [      NumTgt-1:0]               lane_ending_o,
    output logic         [      NumTgt-1:0][JOB_ID_W-1:0] lane_job_id_o,
    // End a lane's job with a status (ignored while the lane is ending or idle)
    input  logic                                          end_valid_i,
    input  logic         [        TgtW-1:0]               end_tgt_i,
    input  logic         [             7:0]               end_status_i,
    input  logic         [            15:0]               end_detail_i,
    // STATUS words out of the output arbiter
    output logic                                          out_valid_o,
    input  logic                                          out_ready_i,
    output logic         [    JOB_ID_W-1:0]               out_job_id_o,
    output logic         [             7:0]               out_status_o,
    // Retry events
    output logic                                          retry_evt_valid_o,
    output hce_ras_evt_t                                  retry_evt_o,
    // Context invalidations
    input  logic                                          ctx_inval_valid_i,
    input  logic         [  CTX_SLOT_W-1:0]               ctx_inval_slot_i,
    // Context-store slot valid bits (level, driven by the test's model of the store)
    input  logic         [NUM_CONTEXTS-1:0]               ctx_slot_valid_i,
    // Window idle
    output logic                                          idle_o
);

  hce_eng_cmd_t cmd;
  always_comb begin
    cmd                   = '0;
    cmd.kind              = cmd_abort_i ? ENG_CMD_ABORT : ENG_CMD_JOB;
    cmd.abort_mask        = cmd_abort_mask_i;
    cmd.job.job_id        = cmd_job_id_i;
    cmd.job.queue         = cmd_queue_i;
    cmd.job.desc.op       = hce_op_e'(cmd_op_i);
    cmd.job.desc.alg      = hce_alg_e'(cmd_alg_i);
    cmd.job.desc.flags    = hce_flags_t'(cmd_flags_i);
    cmd.job.desc.ctx_slot = cmd_ctx_slot_i;
    cmd.job.desc.src_len  = cmd_src_len_i;
    cmd.job.desc.src_addr = 64'(cmd_job_id_i) << 12;
    // TREE parameters: 4,096 leaves, so a TREE job takes a whole core (the small-tree pairing
    // rule, below TREE_PAIR_LEAVES, is checked at the top level by the lane monitor).
    cmd.job.desc.params   = 128'(16'd4096);
    cmd.job.vfy.en        = cmd_vfy_i;
    cmd.job.vfy.cfg.mode  = hce_vfy_mode_e'(cmd_vfy_mode_i);
    cmd.job.vfy.cfg.core  = cmd_vfy_core_i;
  end

  logic           [      NUM_CORES-1:0]            job_valid;
  logic           [      NUM_CORES-1:0]            job_ready;
  hce_core_job_t                                   job;
  logic           [      NUM_CORES-1:0][LANES-1:0] lane_busy;
  logic           [      NUM_CORES-1:0][LANES-1:0] abort;
  logic                                            sts_valid;
  logic                                            sts_ready;
  hce_out_word_t                                   sts;
  logic                                            done_valid;
  hce_done_t                                       done;
  logic           [      NUM_CORES-1:0]            cl_valid;
  logic           [      NUM_CORES-1:0]            cl_ready;
  hce_out_word_t  [      NUM_CORES-1:0]            cl_word;
  hce_out_word_t                                   out_word;
  logic           [DISPATCH_WINDOW-1:0]            win_valid;
  logic           [DISPATCH_WINDOW-1:0]            win_running;
  logic           [      NUM_CORES-1:0][LANES-1:0] lane_assigned;
  logic           [      NUM_CORES-1:0]            vfy_busy;
  logic           [      NUM_CORES-1:0][LANES-1:0] vfy_kill;
  logic                                            vfy_alloc_valid;
  hce_vfy_alloc_t                                  vfy_alloc;

  hce_dispatcher #(
      .NUM_CORES      (NUM_CORES),
      .NUM_QUEUES     (NUM_QUEUES),
      .DISPATCH_WINDOW(DISPATCH_WINDOW),
      .NUM_CONTEXTS   (NUM_CONTEXTS),
      .VERIFY         (VERIFY)
  ) u_dispatcher (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cmd_valid_i      (cmd_valid_i),
      .cmd_ready_o      (cmd_ready_o),
      .cmd_i            (cmd),
      .job_valid_o      (job_valid),
      .job_ready_i      (job_ready),
      .job_o            (job),
      .lane_busy_i      (lane_busy),
      .abort_o          (abort),
      .sts_valid_o      (sts_valid),
      .sts_ready_i      (sts_ready),
      .sts_o            (sts),
      .done_valid_i     (done_valid),
      .done_i           (done),
      .ctx_inval_valid_i(ctx_inval_valid_i),
      .ctx_inval_slot_i (ctx_inval_slot_i),
      .ctx_slot_valid_i (ctx_slot_valid_i),
      .retry_evt_valid_o(retry_evt_valid_o),
      .retry_evt_o      (retry_evt_o),
      .idle_o           (idle_o),
      .issue_pending_o  (),
      .win_count_o      (),
      .win_valid_o      (win_valid),
      .win_running_o    (win_running),
      .lane_assigned_o  (lane_assigned),
      .job_taken_o      (),
      .job_aborted_o    (),
      .bad_job_id_o     (),
      .vfy_busy_i       (vfy_busy),
      .vfy_kill_i       (vfy_kill),
      .vfy_alloc_valid_o(vfy_alloc_valid),
      .vfy_alloc_o      (vfy_alloc)
  );

  // Stand-in clusters.
  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_cl
    logic [LANES-1:0]               busy_q;
    logic [LANES-1:0]               sha_q;
    logic [LANES-1:0]               end_q;
    logic [LANES-1:0][JOB_ID_W-1:0] id_q;
    logic [LANES-1:0][         7:0] st_q;
    logic [LANES-1:0][        15:0] det_q;
    logic                           sha;
    logic                           jl;
    logic                           sel;  // lane whose STATUS word is offered
    logic                           acc;

    assign sha = alg_is_sha256_family(job.alg);
    assign jl = sha ? job.lane : 1'b0;
    assign job_ready[c] = !busy_q[jl] && (!busy_q[!jl] || (sha && sha_q[!jl]));
    assign acc = job_valid[c] && job_ready[c];
    assign sel = !end_q[0];
    assign cl_valid[c] = |end_q;
    always_comb begin
      cl_word[c]        = '0;
      cl_word[c].kind   = OUT_STATUS;
      cl_word[c].job_id = id_q[sel];
      cl_word[c].status = hce_status_e'(st_q[sel]);
      cl_word[c].detail = det_q[sel];
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        busy_q <= '0;
        end_q  <= '0;
      end else begin
        for (int l = 0; l < LANES; l++) begin
          if (cl_valid[c] && cl_ready[c] && (sel == 1'(l))) begin
            busy_q[l] <= 1'b0;
            end_q[l]  <= 1'b0;
          end else if (busy_q[l] && !end_q[l] && abort[c][l]) begin
            end_q[l] <= 1'b1;
            st_q[l]  <= ST_ABORTED;
            det_q[l] <= '0;
          end else if (busy_q[l] && !end_q[l] && end_valid_i && (32'(end_tgt_i) == 2 * c + l)) begin
            end_q[l] <= 1'b1;
            st_q[l]  <= end_status_i;
            det_q[l] <= end_detail_i;
          end
          if (acc && (jl == 1'(l))) begin
            busy_q[l] <= 1'b1;
            sha_q[l]  <= sha;
            id_q[l]   <= job.job_id;
          end
        end
      end
    end

    for (genvar l = 0; l < LANES; l++) begin : gen_lane
      assign lane_busy[c][l]      = busy_q[l];
      assign lane_busy_o[2*c+l]   = busy_q[l];
      assign lane_ending_o[2*c+l] = end_q[l];
      assign lane_job_id_o[2*c+l] = id_q[l];
    end
  end

  always_comb begin
    acc_valid_o = 1'b0;
    acc_tgt_o   = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (job_valid[c] && job_ready[c]) begin
        acc_valid_o = 1'b1;
        acc_tgt_o   = TgtW'(2 * c + 32'(alg_is_sha256_family(job.alg) ? job.lane : 1'b0));
      end
    end
  end
  assign acc_job_id_o   = job.job_id;
  assign acc_retry_o    = job.retry;
  assign acc_resident_o = job.ctx_resident;
  assign acc_role_o     = job.vfy_role;

  // The write DMA's rewind-done toggle, modelled as immediate: a job's bit toggles in the cycle
  // after its ST_RETRY word leaves (no first-attempt write is outstanding in this bench).
  logic [MAX_WINDOW-1:0] rew_tgl_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rew_tgl_q <= '0;
    end else if (out_valid_o && out_ready_i && (out_word.kind == OUT_STATUS) &&
                 (out_word.status == ST_RETRY)) begin
      rew_tgl_q[out_word.job_id] <= !rew_tgl_q[out_word.job_id];
    end
  end

  // Compare channels (VERIFY): the stand-in clusters send only STATUS words, one per lane, so
  // the burst holds are not needed here; the fault reports are not looked at.
  logic           [NUM_CORES-1:0][LANES-1:0] vfy_hold;
  logic           [NUM_CORES-1:0]            vfy_fault_valid;
  hce_vfy_fault_t [NUM_CORES-1:0]            vfy_fault;
  logic                                      unused_vfy;
  assign unused_vfy = ^{vfy_hold, vfy_fault_valid, vfy_fault};

  hce_out_arb #(
      .NUM_CORES(NUM_CORES),
      .VERIFY   (VERIFY)
  ) u_out_arb (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cl_valid_i       (cl_valid),
      .cl_ready_o       (cl_ready),
      .cl_word_i        (cl_word),
      .sts_valid_i      (sts_valid),
      .sts_ready_o      (sts_ready),
      .sts_i            (sts),
      .out_valid_o      (out_valid_o),
      .out_ready_i      (out_ready_i),
      .out_o            (out_word),
      .rew_tgl_i        (rew_tgl_q),
      .spill_ret_gray_i ('0),               // the stand-in clusters send no spill bursts
      .done_valid_o     (done_valid),
      .done_o           (done),
      .vfy_alloc_valid_i(vfy_alloc_valid),
      .vfy_alloc_i      (vfy_alloc),
      .vfy_busy_o       (vfy_busy),
      .vfy_hold_o       (vfy_hold),
      .vfy_kill_o       (vfy_kill),
      .vfy_fault_valid_o(vfy_fault_valid),
      .vfy_fault_o      (vfy_fault)
  );

  assign out_job_id_o = out_word.job_id;
  assign out_status_o = out_word.status;

  hce_disp_chk #(
      .NUM_CORES      (NUM_CORES),
      .DISPATCH_WINDOW(DISPATCH_WINDOW),
      .NUM_CONTEXTS   (NUM_CONTEXTS),
      .VERIFY         (VERIFY)
  ) u_disp_chk (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cmd_valid_i      (cmd_valid_i),
      .cmd_is_job_i     (!cmd_abort_i),
      .cmd_job_id_i     (cmd_job_id_i),
      .done_valid_i     (done_valid),
      .done_i           (done),
      .win_valid_i      (win_valid),
      .win_endable_i    (u_dispatcher.u_win.ent_endable),
      .win_running_i    (win_running),
      .win_count_i      (u_dispatcher.win_count_o),
      .job_valid_i      (job_valid),
      .job_ready_i      (job_ready),
      .job_i            (job),
      .lane_busy_i      (lane_busy),
      .lane_assigned_i  (lane_assigned),
      .pair_hold_i      (u_dispatcher.u_sel.pair_hold_q),
      .abort_i          (abort),
      .retry_evt_valid_i(retry_evt_valid_o),
      .retry_evt_i      (retry_evt_o),
      .ctx_inval_valid_i(ctx_inval_valid_i),
      .ctx_inval_slot_i (ctx_inval_slot_i),
      .ctx_slot_valid_i (ctx_slot_valid_i),
      .sts_valid_i      (sts_valid),
      .sts_ready_i      (sts_ready),
      .sts_job_id_i     (sts.job_id),
      .ras_drop_i       ('0)
  );

endmodule
