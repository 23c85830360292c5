// hce_rdma: read DMA with a SECDED reorder buffer, in-order release per stream and realignment.
// Function : read commands (one byte range of one stream) are queued per stream and cut into
//            INCR bursts of at most 16 beats that never cross a 16-beat-aligned block (so never
//            a 4 KiB boundary). A burst is issued only against a free reorder-buffer slot
//            (slot = ARID index, 16 beats each) while fewer than RD_OUTSTANDING bursts are
//            outstanding; each stream holds at most STREAM_CAP slots and, above its fair share,
//            leaves SHARE slots free for the others, so a stalled stream blocks no other. R beats
//            land in place in any order; slots are released in issue order per stream, each
//            beat as soon as it is written (no wait for RLAST), realigned so that bytes are
//            packed from byte 0, with poison on SLVERR / DECERR (bus_err 1) or an uncorrectable
//            buffer error (bus_err 0). A spill read waits in its stream's queue until
//            spill_seq_ok(spill_done_cnt_i[core], spill_seq) (hce_rdma_split).
// Latency  : command taken in cycle 0, AR valid (unregistered, to the port mux) in cycle 2; an
//            R beat of a stream's head slot taken in cycle 0 gives its output beat in cycle 4.
//            One R beat and one output beat per cycle.
// Handshake: valid/ready on cmd, AR and each stream output; r_ready_o is always high (every
//            issued burst owns its slot). Commands of length 0 are dropped (the cluster never
//            sends them). Bytes of an output beat at and above meta.nbytes are undefined.
//            hce_scrub_ctl scrubs the buffer in cycles without a release read or an R write.
module hce_rdma
  import hce_pkg::*;
  import hce_dma_pkg::*;
#(
    parameter int unsigned AXI_DATA_W = 128,
    parameter int unsigned RD_OUTSTANDING = 16,
    parameter int unsigned RD_BUF_BYTES = 4096,
    parameter int unsigned NUM_CORES = 4,
    localparam int unsigned NUM_STREAMS = 2 * NUM_CORES
) (
    input logic clk_i,  // aclk
    input logic rst_ni,  // aclk reset, active low
    // Read commands from the read-command FIFO
    input logic cmd_valid_i,  // command offered
    output logic cmd_ready_o,  // command taken
    input hce_rd_cmd_t cmd_i,  // command
    // Spill BRESPs taken per core, from the write DMA (spill-read ordering)
    input logic [NUM_CORES-1:0][7:0] spill_done_cnt_i,  // wraps at 256
    // AXI read address to the port mux (class IDC_DATA, index = slot)
    output logic ar_valid_o,  // burst request
    input logic ar_ready_i,  // burst accepted
    output hce_axi_ax_t ar_o,  // burst
    // AXI read data from the port mux
    input logic r_valid_i,  // beat offered
    output logic r_ready_o,  // always ready
    input hce_axi_r_t r_i,  // id, resp, last
    input logic [AXI_DATA_W-1:0] r_data_i,  // beat data
    // Stream outputs to the read-data FIFOs
    output logic [NUM_STREAMS-1:0] out_valid_o,  // beat offered
    input logic [NUM_STREAMS-1:0] out_ready_i,  // beat taken
    output hce_rd_meta_t out_meta_o[NUM_STREAMS],  // nbytes, last, poison
    output logic [AXI_DATA_W-1:0] out_data_o[NUM_STREAMS],  // bytes packed from byte 0
    // RAS: reorder buffer
    output hce_ecc_evt_t evt_o,  // corrected / uncorrectable read event
    input hce_ecc_inj_t inj_i,  // error injection request
    output logic inj_fired_o,  // injection applied
    input hce_scrub_ctrl_t scrub_i,  // background scrub control
    output logic scrub_uncorr_o,  // the scrubber found an uncorrectable word
    output logic [15:0] scrub_uncorr_addr_o  // its word address
);

  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;
  localparam int unsigned BEAT_LOG2 = $clog2(BEAT_BYTES);
  localparam int unsigned SLOT_BYTES = BURST_BEATS * BEAT_BYTES;
  localparam int unsigned BUF_SLOTS = RD_BUF_BYTES / SLOT_BYTES;
  localparam int unsigned NUM_SLOTS = (BUF_SLOTS > 16) ? 16 : BUF_SLOTS;
  localparam int unsigned SLOT_W = (NUM_SLOTS > 1) ? $clog2(NUM_SLOTS) : 1;
  localparam int unsigned STREAM_IDX_W = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1;
  localparam int unsigned SHARE = (NUM_SLOTS / NUM_STREAMS > 1) ? NUM_SLOTS / NUM_STREAMS : 1;
  localparam int unsigned STREAM_CAP = (NUM_SLOTS / 2 > SHARE) ? NUM_SLOTS / 2 : SHARE;
  // A stream's command FIFO holds a held spill read and the four leaf reads that a tree lane
  // may issue behind it (LEAF_AHEAD of hce_cts_tree_rd), so a held spill read never fills it
  // and the shared command input never waits for a spill write.
  localparam int unsigned CMD_DEPTH = 5;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned RAM_ADDR_W = SLOT_W + BURST_LEN_W;
  localparam int unsigned RAM_DATA_W = AXI_DATA_W + 1;
  localparam int unsigned CNT_W = $clog2(NUM_SLOTS + 1);
  localparam int unsigned OSTD_W = $clog2(RD_OUTSTANDING + 1);

  // ---------------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------------
  if (AXI_DATA_W != 64 && AXI_DATA_W != 128) begin : gen_err_data_w
    $error("hce_rdma: AXI_DATA_W must be 64 or 128");
  end
  if (RD_OUTSTANDING < 2 || RD_OUTSTANDING > MAX_RD_OUTSTANDING ||
      (RD_OUTSTANDING & (RD_OUTSTANDING - 1)) != 0) begin : gen_err_outstanding
    $error("hce_rdma: RD_OUTSTANDING must be a power of 2 in 2..16");
  end
  if (RD_BUF_BYTES < 512 || RD_BUF_BYTES > 4096 ||
      (RD_BUF_BYTES & (RD_BUF_BYTES - 1)) != 0) begin : gen_err_buf_bytes
    $error("hce_rdma: RD_BUF_BYTES must be a power of 2 in 512..4096");
  end
  if (RD_BUF_BYTES < RD_OUTSTANDING * SLOT_BYTES) begin : gen_err_buf_small
    $error("hce_rdma: RD_BUF_BYTES must hold RD_OUTSTANDING bursts of 16 beats");
  end
  if (NUM_CORES < 1 || NUM_CORES > MAX_CORES) begin : gen_err_cores
    $error("hce_rdma: NUM_CORES must be 1..4");
  end

  // ---------------------------------------------------------------------------------------------
  // Command input register and end-address computation
  // ---------------------------------------------------------------------------------------------
  hce_rd_cmd_t                   cmd_q;
  logic                          cmd_q_valid;
  logic                          cmd_q_ready;
  logic        [     ADDR_W-1:0] cmd_q_end;
  logic                          cmd_q_drop;
  logic        [NUM_STREAMS-1:0] split_cmd_valid;
  logic        [NUM_STREAMS-1:0] split_cmd_ready;

  hce_skid_buf #(
      .WIDTH($bits(hce_rd_cmd_t))
  ) u_cmd_reg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cmd_valid_i),
      .in_ready_o (cmd_ready_o),
      .in_data_i  (cmd_i),
      .out_valid_o(cmd_q_valid),
      .out_ready_i(cmd_q_ready),
      .out_data_o (cmd_q)
  );

  // Last byte address: a 48-bit pointer add from registered operands into the stream FIFO.
  assign cmd_q_end  = cmd_q.addr + ADDR_W'(cmd_q.len) - 1'b1;
  assign cmd_q_drop = (cmd_q.len == '0) || (32'(cmd_q.stream) >= NUM_STREAMS);

  always_comb begin
    split_cmd_valid = '0;
    cmd_q_ready     = cmd_q_drop;
    for (int unsigned s = 0; s < NUM_STREAMS; s++) begin
      if (32'(cmd_q.stream) == s && !cmd_q_drop) begin
        split_cmd_valid[s] = cmd_q_valid;
        cmd_q_ready        = split_cmd_ready[s];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Per-stream splitters
  // ---------------------------------------------------------------------------------------------
  logic            [NUM_STREAMS-1:0] burst_valid;
  logic            [NUM_STREAMS-1:0] burst_take;
  hce_rdma_burst_t                   burst       [NUM_STREAMS];

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : gen_split
    hce_rdma_split #(
        .AXI_DATA_W(AXI_DATA_W),
        .CMD_DEPTH (CMD_DEPTH)
    ) u_split (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .cmd_valid_i  (split_cmd_valid[s]),
        .cmd_ready_o  (split_cmd_ready[s]),
        .cmd_addr_i   (cmd_q.addr),
        .cmd_end_i    (cmd_q_end),
        .cmd_spill_i  (cmd_q.spill),
        .cmd_seq_i    (cmd_q.spill_seq),
        .spill_done_i (spill_done_cnt_i[s>>1]),
        .burst_valid_o(burst_valid[s]),
        .burst_take_i (burst_take[s]),
        .burst_o      (burst[s])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // Slot accounting
  // ---------------------------------------------------------------------------------------------
  logic [NUM_SLOTS-1:0] slot_free_q;  // slot not owned by a burst
  logic [NUM_SLOTS-1:0] slot_filled_q;  // slot received its RLAST
  logic [CNT_W-1:0] free_cnt_q;
  logic [CNT_W-1:0] stream_cnt_q[NUM_STREAMS];
  logic [OSTD_W-1:0] ostd_cnt_q;  // bursts issued, RLAST not yet received

  logic rel_free_valid;
  logic [SLOT_W-1:0] rel_free_slot;
  logic [STREAM_IDX_W-1:0] rel_free_stream;

  logic [NUM_STREAMS-1:0] issue_req;
  logic [NUM_STREAMS-1:0] issue_gnt;
  logic [STREAM_IDX_W-1:0] arb_idx;
  logic [STREAM_IDX_W-1:0] issue_idx;
  logic [SLOT_W-1:0] low_slot;
  logic issue;
  logic [SLOT_W-1:0] alloc_slot;
  logic ar_hold_q;  // an AR request waits for ar_ready_i: its stream and slot are frozen
  logic [STREAM_IDX_W-1:0] ar_hold_idx_q;
  logic [SLOT_W-1:0] ar_hold_slot_q;
  hce_rdma_slot_t slot_entry;
  hce_rdma_burst_t sel_burst;

  logic r_last_wr;
  logic [SLOT_W-1:0] r_slot;

  // A stream below its share may take any free slot; above it, only while more than SHARE
  // slots stay free; never more than STREAM_CAP (the depth of its release-order FIFO).
  always_comb begin
    for (int unsigned s = 0; s < NUM_STREAMS; s++) begin
      issue_req[s] = burst_valid[s] && (stream_cnt_q[s] < CNT_W'(STREAM_CAP)) &&
                     ((stream_cnt_q[s] < CNT_W'(SHARE)) || (free_cnt_q > CNT_W'(SHARE)));
    end
  end

  // The AR request goes to the port mux without a register. While it waits, its stream and slot
  // stay chosen: the stream's request cannot fall (its counts only move towards eligibility
  // while nothing issues) and only an issue takes a slot.
  assign ar_valid_o = (free_cnt_q != '0) && (ostd_cnt_q < OSTD_W'(RD_OUTSTANDING)) && (|issue_req);
  assign issue      = ar_valid_o && ar_ready_i;

  hce_rr_arb #(
      .N(NUM_STREAMS)
  ) u_issue_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (issue_req),
      .accept_i (ar_valid_o && !ar_hold_q),
      .gnt_o    (issue_gnt),
      .gnt_idx_o(arb_idx)
  );

  assign issue_idx  = ar_hold_q ? ar_hold_idx_q : arb_idx;
  assign alloc_slot = ar_hold_q ? ar_hold_slot_q : low_slot;

  always_comb begin
    burst_take = '0;
    burst_take[issue_idx] = issue;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_hold_q      <= 1'b0;
      ar_hold_idx_q  <= '0;
      ar_hold_slot_q <= '0;
    end else begin
      ar_hold_q      <= ar_valid_o && !ar_ready_i;
      ar_hold_idx_q  <= issue_idx;
      ar_hold_slot_q <= alloc_slot;
    end
  end

  // Lowest free slot (a 16-bit priority encoder on flops).
  always_comb begin
    low_slot = '0;
    for (int s = NUM_SLOTS - 1; s >= 0; s--) begin
      if (slot_free_q[s]) begin
        low_slot = SLOT_W'(s);
      end
    end
  end

  always_comb begin
    sel_burst          = burst[issue_idx];
    ar_o.id            = {IDC_DATA, SLOT_IDX_W'(alloc_slot)};
    ar_o.addr          = {sel_burst.addr[ADDR_W-1:BEAT_LOG2], BEAT_LOG2'(0)};
    ar_o.len           = AXI_LEN_W'(sel_burst.len);
    ar_o.size          = 3'(BEAT_LOG2);
    slot_entry.slot    = SLOT_IDX_W'(alloc_slot);
    slot_entry.len     = sel_burst.len;
    slot_entry.last    = sel_burst.last;
    slot_entry.off     = sel_burst.off;
    slot_entry.flush   = sel_burst.flush;
    slot_entry.tail_nb = sel_burst.tail_nb;
  end

  // Slot ownership: taken at issue, returned when the release reads the slot's last beat.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_free_q <= '1;
    end else begin
      if (issue) begin
        slot_free_q[alloc_slot] <= 1'b0;
      end
      if (rel_free_valid) begin
        slot_free_q[rel_free_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_cnt_q <= CNT_W'(NUM_SLOTS);
    end else if (issue != rel_free_valid) begin
      free_cnt_q <= issue ? free_cnt_q - 1'b1 : free_cnt_q + 1'b1;
    end
  end

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : gen_stream_cnt
    logic take;
    logic give;
    assign take = issue && (issue_idx == STREAM_IDX_W'(s));
    assign give = rel_free_valid && (rel_free_stream == STREAM_IDX_W'(s));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stream_cnt_q[s] <= '0;
      end else if (take != give) begin
        stream_cnt_q[s] <= take ? stream_cnt_q[s] + 1'b1 : stream_cnt_q[s] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ostd_cnt_q <= '0;
    end else if (issue != r_last_wr) begin
      ostd_cnt_q <= issue ? ostd_cnt_q + 1'b1 : ostd_cnt_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // R path: registered, written in place at {slot, beat count of the slot}
  // ---------------------------------------------------------------------------------------------
  logic                         r_valid_q;
  hce_axi_r_t                   r_q;
  logic       [ AXI_DATA_W-1:0] r_data_q;
  logic       [BURST_LEN_W-1:0] wr_beat_q   [NUM_SLOTS];
  logic       [ RAM_DATA_W-1:0] ram_wr_data;
  logic       [ RAM_ADDR_W-1:0] ram_wr_addr;

  assign r_ready_o = 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= r_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_valid_i) begin
      r_q      <= r_i;
      r_data_q <= r_data_i;
    end
  end

  // Beats written into each slot so far (0 again once RLAST is written and the slot is filled).
  logic [NUM_SLOTS-1:0][BURST_LEN_W-1:0] slot_wr_cnt;
  always_comb begin
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      slot_wr_cnt[s] = wr_beat_q[s];
    end
  end

  assign r_slot      = r_q.id[SLOT_W-1:0];
  assign r_last_wr   = r_valid_q && r_q.last;
  assign ram_wr_addr = {r_slot, wr_beat_q[r_slot]};
  assign ram_wr_data = {r_q.resp[1], r_data_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        wr_beat_q[s] <= '0;
      end
    end else if (r_valid_q) begin
      wr_beat_q[r_slot] <= r_q.last ? '0 : wr_beat_q[r_slot] + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_filled_q <= '0;
    end else begin
      if (r_last_wr) begin
        slot_filled_q[r_slot] <= 1'b1;
      end
      if (rel_free_valid) begin
        slot_filled_q[rel_free_slot] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Reorder buffer and release
  // ---------------------------------------------------------------------------------------------
  logic                                     ram_rd_en;
  logic         [           RAM_ADDR_W-1:0] ram_rd_addr;
  logic                                     ram_rd_valid;
  logic         [           RAM_DATA_W-1:0] ram_rd_data;
  // Scrubber: reads only in cycles without a release read, writes back only in cycles without
  // an R beat write, so it never delays traffic; its read results are not release data (the
  // release stage consumes the RAM output only for its own reads).
  logic                                     scr_rd_req;
  logic         [           RAM_ADDR_W-1:0] scr_rd_addr;
  logic                                     scr_rd_gnt;
  logic                                     scr_rsp_scrub;  // this result is a scrub read's
  logic                                     scr_wb_req;
  logic         [           RAM_ADDR_W-1:0] scr_wb_addr;
  logic         [           RAM_DATA_W-1:0] scr_wb_data;
  logic                                     scr_wb_gnt;
  logic         [           RAM_ADDR_W-1:0] scr_uncorr_addr;
  hce_ecc_inj_t                             buf_inj;
  hce_ecc_evt_t                             buf_evt;
  // Words written since reset: the RAM has no reset, so a scrub read of a word never written
  // would report the power-up contents; its result is taken as clean and not reported.
  logic         [NUM_SLOTS*BURST_BEATS-1:0] word_seen_q;
  logic                                     scr_rsp_seen;

  assign scr_rd_gnt = scr_rd_req && !ram_rd_en && !(r_valid_q && (ram_wr_addr == scr_rd_addr));
  // A write-back waits for a cycle with neither an R beat write nor a release read (no address
  // compare on the path from the release stage into the write enable).
  assign scr_wb_gnt = scr_wb_req && !r_valid_q && !ram_rd_en;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_seen_q <= '0;
    end else begin
      if (r_valid_q) begin
        word_seen_q[ram_wr_addr] <= 1'b1;
      end
    end
  end



  // Events of scrub reads of words never written are dropped; every other event goes to RAS.
  always_comb begin
    evt_o = buf_evt;
    if (scr_rsp_scrub && !scr_rsp_seen) begin
      evt_o = '0;
    end
  end

  // A write-back never takes an injected flip: injection targets the next R beat. The gate
  // uses the write-back offer (a flop), so no grant logic lies on the injection path.
  always_comb begin
    buf_inj     = inj_i;
    buf_inj.arm = inj_i.arm && !scr_wb_req;
  end

  hce_scrub_ctl #(
      .DEPTH  (NUM_SLOTS * BURST_BEATS),
      .DATA_W (RAM_DATA_W),
      .RSP_LAT(2)
  ) u_scrub (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ctrl_i       (scrub_i),
      .init_done_o  (),
      .rd_req_o     (scr_rd_req),
      .rd_addr_o    (scr_rd_addr),
      .rd_gnt_i     (scr_rd_gnt),
      .rd_live_i    (word_seen_q[scr_rd_addr]),
      .rsp_valid_i  (ram_rd_valid),
      .rsp_data_i   (ram_rd_data),
      .rsp_corr_i   (buf_evt.corr),
      .rsp_uncorr_i (buf_evt.uncorr),
      .rsp_scrub_o  (scr_rsp_scrub),
      .rsp_live_o   (scr_rsp_seen),
      .usr_rd_en_i  (ram_rd_en),
      .usr_rd_addr_i(ram_rd_addr),
      .usr_wr_en_i  (r_valid_q),
      .usr_wr_addr_i(ram_wr_addr),
      .wb_req_o     (scr_wb_req),
      .wb_addr_o    (scr_wb_addr),
      .wb_data_o    (scr_wb_data),
      .wb_gnt_i     (scr_wb_gnt),
      .fixed_o      (),
      .uncorr_o     (scrub_uncorr_o),
      .uncorr_addr_o(scr_uncorr_addr)
  );

  assign scrub_uncorr_addr_o = 16'(scr_uncorr_addr);

  hce_ecc_ram_2p #(
      .DATA_W(RAM_DATA_W),
      .DEPTH (NUM_SLOTS * BURST_BEATS)
  ) u_buf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .wr_en_i    (r_valid_q || scr_wb_gnt),
      .wr_addr_i  (r_valid_q ? ram_wr_addr : scr_wb_addr),
      .wr_data_i  (r_valid_q ? ram_wr_data : scr_wb_data),
      .rd_en_i    (ram_rd_en || scr_rd_gnt),
      .rd_addr_i  (ram_rd_en ? ram_rd_addr : scr_rd_addr),
      .rd_valid_o (ram_rd_valid),
      .rd_data_o  (ram_rd_data),
      .inj_i      (buf_inj),
      .inj_skip_i (1'b0),
      .inj_fired_o(inj_fired_o),
      .evt_o      (buf_evt)
  );

  hce_rdma_rel #(
      .AXI_DATA_W (AXI_DATA_W),
      .NUM_STREAMS(NUM_STREAMS),
      .NUM_SLOTS  (NUM_SLOTS),
      .STREAM_CAP (STREAM_CAP),
      .OUT_DEPTH  (OUT_DEPTH)
  ) u_rel (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .slot_push_valid_i (issue),
      .slot_push_stream_i(issue_idx),
      .slot_push_i       (slot_entry),
      .slot_filled_i     (slot_filled_q),
      .slot_wr_cnt_i     (slot_wr_cnt),
      .slot_free_valid_o (rel_free_valid),
      .slot_free_o       (rel_free_slot),
      .slot_free_stream_o(rel_free_stream),
      .ram_rd_en_o       (ram_rd_en),
      .ram_rd_addr_o     (ram_rd_addr),
      .ram_rd_data_i     (ram_rd_data),
      .ram_rd_uncorr_i   (buf_evt.uncorr),
      .out_valid_o       (out_valid_o),
      .out_ready_i       (out_ready_i),
      .out_meta_o        (out_meta_o),
      .out_data_o        (out_data_o)
  );

  // Read valid, the R side channel's remaining fields and the command job id are observed by
  // the bound checkers only; the issue arbiter's one-hot grant is not needed beside its index.
  logic unused_rdma;
  assign unused_rdma = ^{ram_rd_valid, r_q.resp[0], cmd_q.job_id, r_q.id, issue_gnt};

endmodule
