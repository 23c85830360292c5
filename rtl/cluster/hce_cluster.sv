// hce_cluster: one core cluster: sequencer, padding unit, controller, unified core, squeeze.
// Function : runs the jobs of one core on its two lanes (dual-lane SHA-224/256, every other
//            algorithm on lane 0): read commands out, read data in, digests and XOF output out
//            as DATA words, then one STATUS word per job. The output register takes a squeeze
//            DATA word or a STATUS word from the controller's register of either lane; an open
//            arbiter burst (DATA words up to burst_end) is only continued by the same job's
//            words or closed by its STATUS, so two jobs never interleave inside a burst. Words
//            of a killed lane's squeeze commands are dropped here; its STATUS word still closes
//            its open burst.
// Latency  : out_o is registered; see the units for their own latencies.
// Handshake: valid/ready on job, rd_cmd, rd (per lane) and out; abort_i is sampled each cycle.
module hce_cluster
  import hce_pkg::*;
  import hce_cluster_pkg::*;
#(
    parameter int unsigned CORE_ID    = 0,
    parameter int unsigned AXI_DATA_W = 128
) (
    input  logic                                      clk_i,           // eclk
    input  logic                                      rst_ni,          // eclk reset, active low
    // Jobs from the dispatcher
    input  logic                                      job_valid_i,     // job offered
    output logic                                      job_ready_o,     // job taken
    input  hce_core_job_t                             job_i,           // job, job_i.lane = lane
    output logic          [LANES-1:0]                 lane_busy_o,     // lane has a job
    output logic          [LANES-1:0]                 lane_sha256_o,   // lane runs SHA-224/256
    // Read commands
    output logic                                      rd_cmd_valid_o,  // command offered
    input  logic                                      rd_cmd_ready_i,  // command taken
    output hce_rd_cmd_t                               rd_cmd_o,        // stream = {CORE_ID, lane}
    // Read data, one stream per lane
    input  logic          [LANES-1:0]                 rd_valid_i,      // beat offered
    output logic          [LANES-1:0]                 rd_ready_o,      // beat taken
    input  hce_rd_meta_t  [LANES-1:0]                 rd_meta_i,       // beat side channel
    input  logic          [LANES-1:0][AXI_DATA_W-1:0] rd_data_i,       // beat bytes, from byte 0
    // Output words
    output logic                                      out_valid_o,     // word offered
    input  logic                                      out_ready_i,     // word taken
    output hce_out_word_t                             out_o,           // DATA or STATUS word
    // Abort
    input  logic          [LANES-1:0]                 abort_i,         // end the lane's job
    // State-bank parity
    output hce_ecc_evt_t                              par_evt_o,       // parity event
    input  hce_ecc_inj_t                              par_inj_i        // parity injection
);

  if (CORE_ID >= MAX_CORES) begin : gen_err_core_id
    $error("hce_cluster: CORE_ID must be below MAX_CORES");
  end
  if ((AXI_DATA_W != 64) && (AXI_DATA_W != 128)) begin : gen_err_axi_data_w
    $error("hce_cluster: AXI_DATA_W must be 64 or 128");
  end

  // Controller <-> sequencer
  logic           [    LANES-1:0]                  ctrl_seq_start;
  hce_seq_job_t                                    ctrl_seq_job;
  logic           [    LANES-1:0]                  ctrl_seq_kill;
  logic           [    LANES-1:0]                  seq_ctrl_idle;
  logic           [    LANES-1:0]                  seq_ctrl_poison;
  logic           [    LANES-1:0]                  seq_ctrl_bus_err;
  // Sequencer -> padding
  logic           [    LANES-1:0]                  seq_pad_valid;
  logic           [    LANES-1:0]                  seq_pad_ready;
  hce_byte_word_t [    LANES-1:0]                  seq_pad_word;
  // Controller <-> padding
  logic           [    LANES-1:0]                  ctrl_pad_start;
  hce_pad_job_t                                    ctrl_pad_job;
  logic           [    LANES-1:0]                  ctrl_pad_flush;
  logic           [    LANES-1:0]                  ctrl_pad_taken;
  logic           [    LANES-1:0]                  ctrl_pad_hold;
  logic           [    LANES-1:0]                  pad_ctrl_blk_ready;
  logic           [    LANES-1:0]                  pad_ctrl_blk_final;
  // Key-store prefix port (no key store attached in this build)
  logic                                            key_pad_valid;
  logic                                            key_pad_ready;
  hce_key_word_t                                   key_pad_word;
  // Padding -> core
  logic                                            pad_core_bb_wr_valid;
  hce_bb_wr_t                                      pad_core_bb_wr;
  // Controller <-> core
  logic                                            ctrl_core_cmd_valid;
  logic                                            core_ctrl_cmd_ready;
  hce_core_cmd_t                                   ctrl_core_cmd;
  logic                                            core_ctrl_bb_taken;
  logic                                            core_ctrl_busy;
  logic           [    LANES-1:0]                  ctrl_core_abort;
  logic           [    LANES-1:0]                  core_ctrl_par_err;
  logic           [    LANES-1:0][            1:0] core_ctrl_par_grp;
  logic           [    LANES-1:0][STATE_IDX_W-1:0] core_ctrl_par_lane;
  logic           [    LANES-1:0]                  core_ctrl_par_multi;
  // Core <-> squeeze
  logic                                            core_sqz_dig_valid;
  logic                                            sqz_core_dig_ready;
  logic           [BLK_WORDS-1:0][     WORD_W-1:0] core_sqz_dig_words;
  // Save / restore port (used by the context store in a later build; idle here)
  logic           [   WORD_W-1:0]                  core_st_rd_data;
  // Controller <-> squeeze
  logic                                            ctrl_sqz_cmd_valid;
  logic                                            sqz_ctrl_cmd_ready;
  hce_sqz_cmd_t                                    ctrl_sqz_cmd;
  logic                                            sqz_ctrl_done;
  logic                                            ctrl_out_sqz_drop;
  // Squeeze -> output mux
  logic                                            sqz_out_valid;
  logic                                            sqz_out_ready;
  hce_out_word_t                                   sqz_out_word;
  // Controller -> output mux, one STATUS register per lane
  logic           [    LANES-1:0]                  ctrl_out_status_valid;
  logic           [    LANES-1:0]                  out_ctrl_status_ready;
  hce_out_word_t  [    LANES-1:0]                  ctrl_out_status;

  hce_seq #(
      .CORE_ID   (CORE_ID),
      .AXI_DATA_W(AXI_DATA_W)
  ) u_seq (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ctrl_seq_start_i  (ctrl_seq_start),
      .ctrl_seq_job_i    (ctrl_seq_job),
      .ctrl_seq_kill_i   (ctrl_seq_kill),
      .seq_ctrl_idle_o   (seq_ctrl_idle),
      .seq_ctrl_poison_o (seq_ctrl_poison),
      .seq_ctrl_bus_err_o(seq_ctrl_bus_err),
      .rd_cmd_valid_o    (rd_cmd_valid_o),
      .rd_cmd_ready_i    (rd_cmd_ready_i),
      .rd_cmd_o          (rd_cmd_o),
      .rd_valid_i        (rd_valid_i),
      .rd_ready_o        (rd_ready_o),
      .rd_meta_i         (rd_meta_i),
      .rd_data_i         (rd_data_i),
      .seq_pad_valid_o   (seq_pad_valid),
      .seq_pad_ready_i   (seq_pad_ready),
      .seq_pad_word_o    (seq_pad_word)
  );

  assign key_pad_valid = 1'b0;
  assign key_pad_word  = '0;

  hce_pad u_pad (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .ctrl_pad_start_i      (ctrl_pad_start),
      .ctrl_pad_job_i        (ctrl_pad_job),
      .ctrl_pad_flush_i      (ctrl_pad_flush),
      .ctrl_pad_taken_i      (ctrl_pad_taken),
      .ctrl_pad_hold_i       (ctrl_pad_hold),
      .pad_ctrl_blk_ready_o  (pad_ctrl_blk_ready),
      .pad_ctrl_blk_final_o  (pad_ctrl_blk_final),
      .seq_pad_valid_i       (seq_pad_valid),
      .seq_pad_ready_o       (seq_pad_ready),
      .seq_pad_word_i        (seq_pad_word),
      .key_pad_valid_i       (key_pad_valid),
      .key_pad_ready_o       (key_pad_ready),
      .key_pad_word_i        (key_pad_word),
      .pad_core_bb_wr_valid_o(pad_core_bb_wr_valid),
      .pad_core_bb_wr_o      (pad_core_bb_wr)
  );

  hce_cluster_ctrl u_ctrl (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .job_valid_i            (job_valid_i),
      .job_ready_o            (job_ready_o),
      .job_i                  (job_i),
      .lane_busy_o            (lane_busy_o),
      .lane_sha256_o          (lane_sha256_o),
      .abort_i                (abort_i),
      .ctrl_seq_start_o       (ctrl_seq_start),
      .ctrl_seq_job_o         (ctrl_seq_job),
      .ctrl_seq_kill_o        (ctrl_seq_kill),
      .seq_ctrl_idle_i        (seq_ctrl_idle),
      .seq_ctrl_poison_i      (seq_ctrl_poison),
      .seq_ctrl_bus_err_i     (seq_ctrl_bus_err),
      .ctrl_pad_start_o       (ctrl_pad_start),
      .ctrl_pad_job_o         (ctrl_pad_job),
      .ctrl_pad_flush_o       (ctrl_pad_flush),
      .ctrl_pad_taken_o       (ctrl_pad_taken),
      .ctrl_pad_hold_o        (ctrl_pad_hold),
      .pad_ctrl_blk_ready_i   (pad_ctrl_blk_ready),
      .pad_ctrl_blk_final_i   (pad_ctrl_blk_final),
      .ctrl_core_cmd_valid_o  (ctrl_core_cmd_valid),
      .core_ctrl_cmd_ready_i  (core_ctrl_cmd_ready),
      .ctrl_core_cmd_o        (ctrl_core_cmd),
      .core_ctrl_bb_taken_i   (core_ctrl_bb_taken),
      .core_ctrl_busy_i       (core_ctrl_busy),
      .ctrl_core_abort_o      (ctrl_core_abort),
      .core_ctrl_par_err_i    (core_ctrl_par_err),
      .core_ctrl_par_grp_i    (core_ctrl_par_grp),
      .core_ctrl_par_lane_i   (core_ctrl_par_lane),
      .core_ctrl_par_multi_i  (core_ctrl_par_multi),
      .par_evt_o              (par_evt_o),
      .ctrl_sqz_cmd_valid_o   (ctrl_sqz_cmd_valid),
      .sqz_ctrl_cmd_ready_i   (sqz_ctrl_cmd_ready),
      .ctrl_sqz_cmd_o         (ctrl_sqz_cmd),
      .sqz_ctrl_done_i        (sqz_ctrl_done),
      .ctrl_out_sqz_drop_o    (ctrl_out_sqz_drop),
      .ctrl_out_status_valid_o(ctrl_out_status_valid),
      .out_ctrl_status_ready_i(out_ctrl_status_ready),
      .ctrl_out_status_o      (ctrl_out_status)
  );

  hce_core u_core (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cmd_valid_i      (ctrl_core_cmd_valid),
      .cmd_ready_o      (core_ctrl_cmd_ready),
      .cmd_i            (ctrl_core_cmd),
      .bb_wr_valid_i    (pad_core_bb_wr_valid),
      .bb_wr_i          (pad_core_bb_wr),
      .bb_taken_o       (core_ctrl_bb_taken),
      .dig_valid_o      (core_sqz_dig_valid),
      .dig_ready_i      (sqz_core_dig_ready),
      .dig_words_o      (core_sqz_dig_words),
      .st_rd_en_i       (1'b0),
      .st_rd_idx_i      ('0),
      .st_rd_data_o     (core_st_rd_data),
      .st_wr_en_i       (1'b0),
      .st_wr_idx_i      ('0),
      .st_wr_half_mask_i('0),
      .st_wr_data_i     ('0),
      .busy_o           (core_ctrl_busy),
      .abort_i          (ctrl_core_abort),
      .par_err_o        (core_ctrl_par_err),
      .par_grp_o        (core_ctrl_par_grp),
      .par_lane_o       (core_ctrl_par_lane),
      .par_multi_o      (core_ctrl_par_multi),
      .par_inj_i        (par_inj_i)
  );

  hce_squeeze u_squeeze (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cmd_valid_i(ctrl_sqz_cmd_valid),
      .cmd_ready_o(sqz_ctrl_cmd_ready),
      .cmd_i      (ctrl_sqz_cmd),
      .dig_valid_i(core_sqz_dig_valid),
      .dig_ready_o(sqz_core_dig_ready),
      .dig_words_i(core_sqz_dig_words),
      .out_valid_o(sqz_out_valid),
      .out_ready_i(sqz_out_ready),
      .out_o      (sqz_out_word),
      .done_o     (sqz_ctrl_done)
  );

  // -----------------------------------------------------------------------------------------
  // Output mux and register
  // -----------------------------------------------------------------------------------------
  logic                         out_valid_q;
  hce_out_word_t                out_word_q;
  logic                         out_free;
  logic                         burst_open_q;
  logic          [JOB_ID_W-1:0] burst_job_q;
  logic                         sqz_ok;
  logic          [   LANES-1:0] status_ok;
  logic          [   LANES-1:0] pick_status;
  logic                         pick_sqz;
  hce_out_word_t                status_word;

  // An open burst takes only words of its own job: its DATA words or its STATUS word, which
  // closes it. Every job's STATUS word follows its last DATA word from its own lane register,
  // so a burst whose remaining DATA words were dropped by a kill is still closed, and a STATUS
  // word of the other lane that waits for the burst never holds up the one that closes it.
  assign out_free = !out_valid_q || out_ready_i;
  assign sqz_ok = sqz_out_valid && !ctrl_out_sqz_drop &&
      (!burst_open_q || (sqz_out_word.job_id == burst_job_q));
  for (genvar l = 0; l < LANES; l++) begin : gen_status_ok
    assign status_ok[l] = ctrl_out_status_valid[l] &&
        (!burst_open_q || (ctrl_out_status[l].job_id == burst_job_q));
  end
  // A STATUS word goes first (lane 0, then lane 1): it either closes its own job's burst or
  // starts no burst.
  assign pick_status[0] = out_free && status_ok[0];
  assign pick_status[1] = out_free && status_ok[1] && !status_ok[0];
  assign pick_sqz = out_free && sqz_ok && (status_ok == '0);
  assign status_word = status_ok[0] ? ctrl_out_status[0] : ctrl_out_status[1];

  assign sqz_out_ready = ctrl_out_sqz_drop || pick_sqz;
  assign out_ctrl_status_ready = pick_status;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      burst_open_q <= 1'b0;
    end else begin
      if ((pick_status != '0) || pick_sqz) begin
        out_valid_q <= 1'b1;
      end else if (out_ready_i) begin
        out_valid_q <= 1'b0;
      end
      if (pick_status != '0) begin
        burst_open_q <= 1'b0;
      end else if (pick_sqz) begin
        burst_open_q <= !sqz_out_word.burst_end;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick_status != '0) begin
      out_word_q <= status_word;
    end else if (pick_sqz) begin
      out_word_q  <= sqz_out_word;
      burst_job_q <= sqz_out_word.job_id;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_o       = out_word_q;

endmodule
