// hce_inline: AXI4-Stream inline path: packet buffer, packet table, hash reader and egress.
// Function : packets from s_axis are written into a SECDED packet buffer (hce_inline_ing,
//            hce_inline_buf) and tracked in arrival order (hce_inline_ptab), which offers each
//            packet as a job once its first block is in. Read commands of those jobs are served
//            from the buffer with TKEEP null bytes removed (hce_inline_rd); the jobs' output
//            words fill the APPEND digest slots (hce_inline_dgst); packets leave on m_axis in
//            arrival order, APPEND after their digest with the digest appended, RECORD,
//            unhashed and too-long packets cut-through (hce_inline_egr).
// Latency  : see the submodules; a 64-byte SHA-256 APPEND packet's latency is set by its job.
// Handshake: both stream ports are AXI4-Stream; job_*, cmd_* and out_* are valid/ready;
//            dg_valid_i is taken in every cycle. The unit's control inputs are quasi-static
//            CSRs except flush_i and eng_abort_i (pulses).
module hce_inline
  import hce_pkg::*;
  import hce_inline_pkg::*;
#(
    parameter int unsigned AXI_DATA_W = 128,
    parameter int unsigned INLINE_BUF_BYTES = 32768,
    parameter int unsigned INLINE_PKTS = 16,
    parameter int unsigned NUM_CORES = 4,
    parameter int unsigned NUM_QUEUES = 8,
    // Job path options of the integration: OPEN_JOBS 0 offers a packet only once its TLAST is
    // in (closed-length jobs); RECORD_HASH 0 passes RECORD packets unhashed with ST_ABORTED.
    parameter bit OPEN_JOBS = 1,
    parameter bit RECORD_HASH = 1,
    localparam int unsigned BB = AXI_DATA_W / 8,
    localparam int unsigned NUM_STREAMS = 2 * NUM_CORES,
    localparam int unsigned PW = $clog2(INLINE_PKTS)
) (
    input logic clk_i,  // aclk
    input logic rst_ni,  // aclk reset
    // Subordinate stream
    input logic s_axis_tvalid_i,  // beat valid
    output logic s_axis_tready_o,  // beat taken
    input logic [AXI_DATA_W-1:0] s_axis_tdata_i,  // data
    input logic [BB-1:0] s_axis_tkeep_i,  // kept bytes
    input logic s_axis_tlast_i,  // last beat
    input logic [INL_TID_W-1:0] s_axis_tid_i,  // profile
    // Manager stream
    output logic m_axis_tvalid_o,  // beat valid
    input logic m_axis_tready_i,  // beat taken
    output logic [AXI_DATA_W-1:0] m_axis_tdata_o,  // data
    output logic [BB-1:0] m_axis_tkeep_o,  // kept bytes
    output logic m_axis_tlast_o,  // last beat
    output logic [INL_TID_W-1:0] m_axis_tid_o,  // TID
    output hce_inline_tuser_t m_axis_tuser_o,  // digest, status, poison
    // Control (CSRs)
    input hce_inl_prof_t [INL_PROFILES-1:0] prof_i,  // stream profiles
    input logic enable_i,  // INL_CTRL.enable
    input logic flush_i,  // pulse: start a flush
    output logic flush_busy_o,  // INL_STATUS.flush busy
    input logic eng_abort_i,  // pulse: engine reset
    input logic eng_busy_i,  // engine held in reset
    input logic eng_cut_i,  // the aclk-domain units are in reset (hce_inline_erst)
    input logic [NUM_QUEUES-1:0] q_halted_i,  // queues halted
    output logic [7:0] pkt_cnt_o,  // packets in the table
    output logic [31:0] free_bytes_o,  // INL_FREE
    output logic cnt_pkt_o,  // pulse: packet in
    output logic cnt_tid_err_o,  // pulse: STREAM_TID
    output logic cnt_tl_o,  // pulse: too-long
    output logic cnt_poison_o,  // pulse: poisoned beat
    // Job offer
    output logic job_valid_o,  // job offered
    input logic job_ready_i,  // job taken
    output hce_inl_job_t job_o,  // the job
    // Hash-read commands and read streams
    input logic cmd_valid_i,  // command offered
    output logic cmd_ready_o,  // command taken
    input hce_inl_rd_cmd_t cmd_i,  // stream and packet
    output logic [NUM_STREAMS-1:0] out_valid_o,  // beat offered
    input logic [NUM_STREAMS-1:0] out_ready_i,  // beat taken
    output hce_rd_meta_t [NUM_STREAMS-1:0] out_meta_o,  // nbytes, last, poison
    output logic [NUM_STREAMS-1:0][AXI_DATA_W-1:0] out_data_o,  // bytes from byte 0
    // Output words of inline jobs (digest and STATUS)
    input logic dg_valid_i,  // word (always taken)
    input logic [PW-1:0] dg_pkt_i,  // its packet
    input hce_out_word_t dg_word_i,  // the word
    // Error log and RAS
    output logic err_valid_o,  // pulse: record
    output hce_inl_err_t err_o,  // the record
    input hce_scrub_ctrl_t scrub_i,  // scrub control
    input hce_ecc_inj_t inj_i,  // injection request
    output logic inj_fired_o,  // injection applied
    output hce_ecc_evt_t ecc_evt_o,  // buffer ECC event
    output logic scrub_uncorr_o,  // scrub found an error
    output logic [15:0] scrub_addr_o  // at this word
);

  localparam int unsigned DEPTH = INLINE_BUF_BYTES / BB;
  localparam int unsigned AW = $clog2(DEPTH);
  localparam int unsigned DGN_W = 6;
  localparam int unsigned RD_TAG_W = PW + 3;  // egress tag; the hash reader's stream fits
  localparam int unsigned WORD_DATA_W = AXI_DATA_W + BB + 2;

  if (INLINE_BUF_BYTES < 4096 || INLINE_BUF_BYTES > 65536 ||
      (INLINE_BUF_BYTES & (INLINE_BUF_BYTES - 1)) != 0) begin : gen_err_buf
    $error("hce_inline: INLINE_BUF_BYTES must be a power of 2 in 4096..65536");
  end
  if (INLINE_PKTS < 4 || INLINE_PKTS > 32 || (INLINE_PKTS & (INLINE_PKTS - 1)) != 0)
  begin : gen_err_pkts
    $error("hce_inline: INLINE_PKTS must be a power of 2 in 4..32");
  end
  if (NUM_CORES < 1 || NUM_CORES > MAX_CORES) begin : gen_err_cores
    $error("hce_inline: NUM_CORES out of range");
  end

  // Ingress <-> table
  logic                                           ing_alloc;
  hce_inl_snap_t                                  ing_snap;
  logic          [  INL_TID_W-1:0]                ing_tid;
  logic                                           ing_no_hash;
  hce_status_e                                    ing_status;
  logic          [      DGN_W-1:0]                ing_dg_n;
  logic                                           ing_blk;
  logic                                           ing_tl;
  logic                                           ing_last;
  logic          [           AW:0]                ing_end;
  logic          [      LEN_W-1:0]                ing_bytes;
  logic          [      LEN_W-1:0]                ing_max_len;
  logic                                           tab_full;
  logic                                           cur_is_head;
  logic          [           AW:0]                wr_ptr;
  logic          [           AW:0]                free_ptr;
  // Buffer ports
  logic                                           ing_wr;
  logic                                           ing_gnt;
  logic          [         AW-1:0]                ing_addr;
  logic          [WORD_DATA_W-1:0]                ing_data;
  logic                                           dg_wr;
  logic          [         AW-1:0]                dg_addr;
  logic          [WORD_DATA_W-1:0]                dg_data;
  logic                                           egr_req;
  logic                                           egr_gnt;
  logic          [         AW-1:0]                egr_addr;
  logic          [   RD_TAG_W-1:0]                egr_tag;
  logic                                           hsh_req;
  logic                                           hsh_gnt;
  logic          [         AW-1:0]                hsh_addr;
  logic          [   RD_TAG_W-1:0]                hsh_tag;
  logic                                           rd_valid;
  logic                                           rd_who;
  logic          [   RD_TAG_W-1:0]                rd_tag;
  logic          [WORD_DATA_W-1:0]                rd_data;
  logic                                           rd_uncorr;
  logic                                           init_done;
  // Table entry state
  logic          [INLINE_PKTS-1:0]                ent_vld;
  logic          [INLINE_PKTS-1:0][INL_TID_W-1:0] ent_tid;
  logic          [INLINE_PKTS-1:0][         AW:0] ent_start;
  logic          [INLINE_PKTS-1:0][         AW:0] ent_end;
  logic          [INLINE_PKTS-1:0][    DGN_W-1:0] ent_dg_n;
  logic          [INLINE_PKTS-1:0]                ent_in_done;
  logic          [INLINE_PKTS-1:0]                ent_cut;
  logic          [INLINE_PKTS-1:0]                ent_cancel;
  logic          [INLINE_PKTS-1:0]                ent_flushed;
  logic          [INLINE_PKTS-1:0]                ent_hash_end;
  logic          [INLINE_PKTS-1:0]                ent_egr_done;
  hce_status_e   [INLINE_PKTS-1:0]                ent_status;
  // Reader, egress and digest-writer progress
  logic                                           hrd_start;
  logic          [         PW-1:0]                hrd_start_pkt;
  logic          [   STREAM_W-1:0]                hrd_start_str;
  logic                                           hrd_done;
  logic          [         PW-1:0]                hrd_done_pkt;
  logic          [NUM_STREAMS-1:0][         AW:0] hrd_pos;
  logic                                           hend;
  logic          [         PW-1:0]                hend_pkt;
  hce_status_e                                    hend_status;
  logic                                           egr_on;
  logic                                           egr_adv;
  logic                                           egr_avail;
  logic          [         PW-1:0]                egr_idx;
  logic          [           AW:0]                egr_ptr;
  logic          [INLINE_PKTS-1:0]                egr_done;
  logic                                           egr_poison;
  logic          [         PW-1:0]                egr_poison_pkt;
  logic                                           flush_busy;
  logic          [           AW:0]                used_words;

  hce_inline_ing #(
      .AXI_DATA_W (AXI_DATA_W),
      .DEPTH      (DEPTH),
      .NUM_QUEUES (NUM_QUEUES),
      .DGN_W      (DGN_W),
      .RECORD_HASH(RECORD_HASH)
  ) u_ing (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_axis_tvalid_i(s_axis_tvalid_i),
      .s_axis_tready_o(s_axis_tready_o),
      .s_axis_tdata_i (s_axis_tdata_i),
      .s_axis_tkeep_i (s_axis_tkeep_i),
      .s_axis_tlast_i (s_axis_tlast_i),
      .s_axis_tid_i   (s_axis_tid_i),
      .prof_i         (prof_i),
      .enable_i       (enable_i),
      .init_done_i    (init_done),
      .eng_busy_i     (eng_busy_i),
      .q_halted_i     (q_halted_i),
      .flush_busy_i   (flush_busy),
      .alloc_o        (ing_alloc),
      .snap_o         (ing_snap),
      .tid_o          (ing_tid),
      .no_hash_o      (ing_no_hash),
      .status_o       (ing_status),
      .dg_n_o         (ing_dg_n),
      .blk_o          (ing_blk),
      .tl_o           (ing_tl),
      .last_o         (ing_last),
      .end_o          (ing_end),
      .bytes_o        (ing_bytes),
      .max_len_o      (ing_max_len),
      .full_i         (tab_full),
      .is_head_i      (cur_is_head),
      .free_ptr_i     (free_ptr),
      .wr_o           (ing_wr),
      .gnt_i          (ing_gnt),
      .wr_addr_o      (ing_addr),
      .wr_data_o      (ing_data),
      .wr_ptr_o       (wr_ptr),
      .cnt_tid_err_o  (cnt_tid_err_o),
      .cnt_tl_o       (cnt_tl_o)
  );

  hce_inline_ptab #(
      .PKTS       (INLINE_PKTS),
      .AW         (AW),
      .NUM_STREAMS(NUM_STREAMS),
      .DGN_W      (DGN_W),
      .OPEN_JOBS  (OPEN_JOBS)
  ) u_ptab (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ing_alloc_i    (ing_alloc),
      .ing_tid_i      (ing_tid),
      .ing_snap_i     (ing_snap),
      .ing_no_hash_i  (ing_no_hash),
      .ing_status_i   (ing_status),
      .ing_dg_n_i     (ing_dg_n),
      .ing_blk_i      (ing_blk),
      .ing_tl_i       (ing_tl),
      .ing_last_i     (ing_last),
      .ing_end_i      (ing_end),
      .ing_bytes_i    (ing_bytes),
      .ing_max_len_i  (ing_max_len),
      .wr_ptr_i       (wr_ptr),
      .full_o         (tab_full),
      .cur_is_head_o  (cur_is_head),
      .hrd_start_i    (hrd_start),
      .hrd_start_pkt_i(hrd_start_pkt),
      .hrd_start_str_i(hrd_start_str),
      .hrd_done_i     (hrd_done),
      .hrd_done_pkt_i (hrd_done_pkt),
      .hrd_pos_i      (hrd_pos),
      .hend_i         (hend),
      .hend_pkt_i     (hend_pkt),
      .hend_status_i  (hend_status),
      .egr_adv_i      (egr_adv),
      .egr_avail_o    (egr_avail),
      .egr_on_i       (egr_on),
      .egr_idx_i      (egr_idx),
      .egr_ptr_i      (egr_ptr),
      .egr_done_i     (egr_done),
      .egr_poison_i   (egr_poison),
      .egr_pkt_i      (egr_poison_pkt),
      .flush_i        (flush_i),
      .flush_busy_o   (flush_busy),
      .eng_abort_i    (eng_abort_i),
      .eng_cut_i      (eng_cut_i),
      .ent_vld_o      (ent_vld),
      .ent_tid_o      (ent_tid),
      .ent_start_o    (ent_start),
      .ent_end_o      (ent_end),
      .ent_dg_n_o     (ent_dg_n),
      .ent_in_done_o  (ent_in_done),
      .ent_cut_o      (ent_cut),
      .ent_cancel_o   (ent_cancel),
      .ent_flushed_o  (ent_flushed),
      .ent_hash_end_o (ent_hash_end),
      .ent_egr_done_o (ent_egr_done),
      .ent_status_o   (ent_status),
      .free_ptr_o     (free_ptr),
      .job_valid_o    (job_valid_o),
      .job_ready_i    (job_ready_i),
      .job_o          (job_o),
      .err_valid_o    (err_valid_o),
      .err_o          (err_o),
      .pkt_cnt_o      (pkt_cnt_o)
  );

  hce_inline_buf #(
      .WORD_DATA_W(WORD_DATA_W),
      .DEPTH      (DEPTH),
      .RD_TAG_W   (RD_TAG_W)
  ) u_buf (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .dg_wr_i       (dg_wr),
      .dg_addr_i     (dg_addr),
      .dg_data_i     (dg_data),
      .ing_wr_i      (ing_wr),
      .ing_gnt_o     (ing_gnt),
      .ing_addr_i    (ing_addr),
      .ing_data_i    (ing_data),
      .egr_req_i     (egr_req),
      .egr_gnt_o     (egr_gnt),
      .egr_addr_i    (egr_addr),
      .egr_tag_i     (egr_tag),
      .hsh_req_i     (hsh_req),
      .hsh_gnt_o     (hsh_gnt),
      .hsh_addr_i    (hsh_addr),
      .hsh_tag_i     (hsh_tag),
      .rd_valid_o    (rd_valid),
      .rd_who_o      (rd_who),
      .rd_tag_o      (rd_tag),
      .rd_data_o     (rd_data),
      .rd_uncorr_o   (rd_uncorr),
      .free_ptr_i    (free_ptr),
      .wr_ptr_i      (wr_ptr),
      .scrub_i       (scrub_i),
      .init_done_o   (init_done),
      .inj_i         (inj_i),
      .inj_fired_o   (inj_fired_o),
      .evt_o         (ecc_evt_o),
      .scrub_uncorr_o(scrub_uncorr_o),
      .scrub_addr_o  (scrub_addr_o)
  );

  hce_inline_egr #(
      .AXI_DATA_W(AXI_DATA_W),
      .AW        (AW),
      .PKTS      (INLINE_PKTS),
      .DGN_W     (DGN_W),
      .RD_TAG_W  (RD_TAG_W)
  ) u_egr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tkeep_o (m_axis_tkeep_o),
      .m_axis_tlast_o (m_axis_tlast_o),
      .m_axis_tid_o   (m_axis_tid_o),
      .m_axis_tuser_o (m_axis_tuser_o),
      .ent_vld_i      (ent_vld),
      .ent_tid_i      (ent_tid),
      .ent_start_i    (ent_start),
      .ent_end_i      (ent_end),
      .ent_dg_n_i     (ent_dg_n),
      .ent_in_done_i  (ent_in_done),
      .ent_cut_i      (ent_cut),
      .ent_flushed_i  (ent_flushed),
      .ent_hash_end_i (ent_hash_end),
      .ent_egr_done_i (ent_egr_done),
      .ent_status_i   (ent_status),
      .wr_ptr_i       (wr_ptr),
      .avail_i        (egr_avail),
      .adv_o          (egr_adv),
      .on_o           (egr_on),
      .idx_o          (egr_idx),
      .ptr_o          (egr_ptr),
      .done_o         (egr_done),
      .poison_o       (egr_poison),
      .poison_pkt_o   (egr_poison_pkt),
      .rd_req_o       (egr_req),
      .rd_gnt_i       (egr_gnt),
      .rd_addr_o      (egr_addr),
      .rd_tag_o       (egr_tag),
      .rd_valid_i     (rd_valid && !rd_who),
      .rd_tag_i       (rd_tag),
      .rd_data_i      (rd_data),
      .rd_uncorr_i    (rd_uncorr)
  );

  hce_inline_rd #(
      .AXI_DATA_W (AXI_DATA_W),
      .AW         (AW),
      .PKTS       (INLINE_PKTS),
      .NUM_STREAMS(NUM_STREAMS),
      .RD_TAG_W   (RD_TAG_W)
  ) u_rd (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cmd_valid_i  (cmd_valid_i),
      .cmd_ready_o  (cmd_ready_o),
      .cmd_i        (cmd_i),
      .abort_i      (eng_abort_i),
      .ent_start_i  (ent_start),
      .ent_end_i    (ent_end),
      .ent_in_done_i(ent_in_done),
      .ent_cancel_i (ent_cancel),
      .wr_ptr_i     (wr_ptr),
      .start_o      (hrd_start),
      .start_pkt_o  (hrd_start_pkt),
      .start_str_o  (hrd_start_str),
      .done_o       (hrd_done),
      .done_pkt_o   (hrd_done_pkt),
      .pos_o        (hrd_pos),
      .rd_req_o     (hsh_req),
      .rd_gnt_i     (hsh_gnt),
      .rd_addr_o    (hsh_addr),
      .rd_tag_o     (hsh_tag),
      .rd_valid_i   (rd_valid && rd_who),
      .rd_data_i    (rd_data),
      .rd_uncorr_i  (rd_uncorr),
      .out_valid_o  (out_valid_o),
      .out_ready_i  (out_ready_i),
      .out_meta_o   (out_meta_o),
      .out_data_o   (out_data_o)
  );

  hce_inline_dgst #(
      .AXI_DATA_W(AXI_DATA_W),
      .AW        (AW),
      .PKTS      (INLINE_PKTS),
      .DGN_W     (DGN_W)
  ) u_dgst (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .in_valid_i   (dg_valid_i),
      .in_pkt_i     (dg_pkt_i),
      .in_word_i    (dg_word_i),
      .ent_vld_i    (ent_vld),
      .ent_end_i    (ent_end),
      .ent_dg_n_i   (ent_dg_n),
      .ent_cancel_i (ent_cancel),
      .abort_i      (eng_abort_i),
      .hend_o       (hend),
      .hend_pkt_o   (hend_pkt),
      .hend_status_o(hend_status),
      .wr_o         (dg_wr),
      .wr_addr_o    (dg_addr),
      .wr_data_o    (dg_data)
  );

  assign flush_busy_o = flush_busy;
  assign used_words = wr_ptr - free_ptr;
  assign free_bytes_o = 32'((AW + 1)'(DEPTH) - used_words) << $clog2(BB);
  assign cnt_pkt_o = ing_alloc;
  assign cnt_poison_o = egr_poison;

endmodule
