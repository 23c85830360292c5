// hce_seq: input sequencer of one core cluster (read commands and read-data front end).
// Function : per lane, on a start pulse, issues the job's read commands through one shared
//            command register: the auxiliary segment first (cSHAKE N || S, template), then the
//            source segment (none when empty), then, for a job with to_cts, the chain and tree
//            sequencer's commands of the lane (leaf and spill reads, their spill fields kept).
//            The lanes share the register round-robin. Each lane's read stream (AXI_DATA_W =
//            64 or 128, bytes packed from byte 0) is cut into 64-bit words with a byte count
//            and a segment-last flag, for the padding unit or (to_cts) the chain and tree
//            sequencer. A poisoned beat is never forwarded: the lane reports poison once and
//            drains every remaining beat of the commands it has issued, taking and dropping
//            the lane's further chain and tree commands; a kill does the same, no report.
// Latency  : a start reaches rd_cmd_o in 1 cycle (the command register loads from the start's
//            job in the start cycle when it wins); a read beat reaches the padding unit or the
//            chain and tree sequencer 1 cycle after it is accepted (2-entry word FIFO per lane,
//            flop outputs).
// Handshake: valid/ready on rd_cmd, rd, the word streams and the chain and tree commands;
//            rd_ready_o depends on this unit's flops and the offered beat's side channel, never
//            on the word consumers. seq_ctrl_idle_o: the lane has no command to issue, no beat
//            due, no word buffered.
module hce_seq
  import hce_pkg::*;
  import hce_cluster_pkg::*;
#(
    parameter int unsigned CORE_ID    = 0,
    parameter int unsigned AXI_DATA_W = 128
) (
    input logic clk_i,  // eclk
    input logic rst_ni,  // eclk reset, active low
    // Controller
    input logic [LANES-1:0] ctrl_seq_start_i,  // lane starts a job
    input hce_seq_job_t ctrl_seq_job_i,  // segments of that job
    input logic [LANES-1:0] ctrl_seq_kill_i,  // stop issuing, drain
    output logic [LANES-1:0] seq_ctrl_idle_o,  // lane quiet
    output logic [LANES-1:0] seq_ctrl_poison_o,  // pulse: poisoned beat
    output logic [LANES-1:0] seq_ctrl_bus_err_o,  // with poison: bus error
    // Read commands
    output logic rd_cmd_valid_o,  // command offered
    input logic rd_cmd_ready_i,  // command taken
    output hce_rd_cmd_t rd_cmd_o,  // command
    // Read data, one stream per lane
    input logic [LANES-1:0] rd_valid_i,  // beat offered
    output logic [LANES-1:0] rd_ready_o,  // beat taken
    input hce_rd_meta_t [LANES-1:0] rd_meta_i,  // beat side channel
    input logic [LANES-1:0][AXI_DATA_W-1:0] rd_data_i,  // beat bytes
    // Word streams to the padding unit
    output logic [LANES-1:0] seq_pad_valid_o,  // word offered
    input logic [LANES-1:0] seq_pad_ready_i,  // word taken
    output hce_byte_word_t [LANES-1:0] seq_pad_word_o,  // word
    // Word streams to the chain and tree sequencers (jobs with to_cts)
    output logic [LANES-1:0] seq_cts_valid_o,  // word offered
    input logic [LANES-1:0] seq_cts_ready_i,  // word taken
    output hce_byte_word_t [LANES-1:0] seq_cts_word_o,  // word
    // Read commands of the chain and tree sequencers
    input logic [LANES-1:0] cts_seq_cmd_valid_i,  // command offered
    output logic [LANES-1:0] cts_seq_cmd_ready_o,  // command taken (or dropped in a drain)
    input hce_cts_rd_t [LANES-1:0] cts_seq_cmd_i  // command
);

  localparam int unsigned WORD_FIFO_DEPTH = 2;
  localparam int unsigned WORD_FIFO_CNT_W = $clog2(WORD_FIFO_DEPTH + 1);
  localparam int unsigned BYTE_WORD_W = $bits(hce_byte_word_t);
  // Commands issued and not complete per lane: two segments, or the chain and tree sequencer's
  // reads (it keeps at most LEAF_AHEAD + 1 outstanding).
  localparam int unsigned SEG_CNT_W = 4;

  if (CORE_ID >= MAX_CORES) begin : gen_err_core_id
    $error("hce_seq: CORE_ID must be below MAX_CORES");
  end
  if ((AXI_DATA_W != 64) && (AXI_DATA_W != 128)) begin : gen_err_axi_data_w
    $error("hce_seq: AXI_DATA_W must be 64 or 128");
  end

  localparam logic [CORE_ID_W-1:0] CORE_IDX = CORE_ID_W'(CORE_ID);

  // -----------------------------------------------------------------------------------------
  // Per-lane command state
  // -----------------------------------------------------------------------------------------
  hce_seq_job_t [LANES-1:0] job_q;
  logic [LANES-1:0] pend_aux_q;
  logic [LANES-1:0] pend_aux_d;
  logic [LANES-1:0] pend_src_q;
  logic [LANES-1:0] pend_src_d;
  logic [LANES-1:0] drain_q;
  logic [LANES-1:0] drain_d;
  logic [LANES-1:0] to_cts_q;
  logic [LANES-1:0][SEG_CNT_W-1:0] issued_q;
  logic [LANES-1:0][SEG_CNT_W-1:0] issued_d;
  logic [LANES-1:0][SEG_CNT_W-1:0] lasts_q;
  logic [LANES-1:0][SEG_CNT_W-1:0] lasts_d;

  // Segments and job a lane can issue from in this cycle: a start's own job, else the flops
  logic [LANES-1:0] aux_now;
  logic [LANES-1:0] src_now;
  logic [LANES-1:0] cts_now;
  hce_seq_job_t [LANES-1:0] job_now;

  // Command register and its lane arbitration
  logic rd_cmd_valid_q;
  hce_rd_cmd_t rd_cmd_q;
  logic rd_cmd_load;
  logic [LANES-1:0] cmd_req;
  logic [LANES-1:0] cmd_gnt;
  logic cmd_gnt_lane;
  logic rr_lane_q;
  hce_rd_cmd_t cmd_next;

  // Data path per lane
  logic [LANES-1:0] beat_accept;
  logic [LANES-1:0] poison_now;
  logic [LANES-1:0] fifo_in_valid;
  logic [LANES-1:0] fifo_in_ready;
  hce_byte_word_t [LANES-1:0] fifo_in_word;
  logic [LANES-1:0] fifo_out_valid;
  logic [LANES-1:0] fifo_out_ready;
  logic [LANES-1:0][WORD_FIFO_CNT_W-1:0] fifo_count;
  logic [LANES-1:0] half_busy;
  logic [LANES-1:0] offer_stalled_q;

  // A start takes part in the arbitration of its own cycle, so its first command can load the
  // register at once. A lane starts only when it is idle (no segment pending, nothing issued
  // outstanding), so the start's segments replace nothing.
  for (genvar l = 0; l < LANES; l++) begin : gen_req
    assign aux_now[l] = ctrl_seq_start_i[l] ? (ctrl_seq_job_i.aux_len != '0) : pend_aux_q[l];
    assign src_now[l] = ctrl_seq_start_i[l] ? (ctrl_seq_job_i.src_len != '0) : pend_src_q[l];
    assign job_now[l] = ctrl_seq_start_i[l] ? ctrl_seq_job_i : job_q[l];
    // A chain or tree command waits behind the job's own segments; a drain drops it.
    assign cts_now[l] = cts_seq_cmd_valid_i[l] & to_cts_q[l] & ~ctrl_seq_start_i[l] &
        ~aux_now[l] & ~src_now[l] & ~drain_q[l];
    assign cmd_req[l] = aux_now[l] | src_now[l] | cts_now[l];
    assign cts_seq_cmd_ready_o[l] = (cmd_gnt[l] & cts_now[l]) | (drain_q[l] & ~ctrl_seq_start_i[l]);
  end

  // Round-robin between the two lanes: the lane after the last granted one wins a tie.
  always_comb begin
    cmd_gnt_lane = 1'b0;
    if (cmd_req[1] && (!cmd_req[0] || !rr_lane_q)) begin
      cmd_gnt_lane = 1'b1;
    end
  end

  assign rd_cmd_load = (cmd_req != '0) && (!rd_cmd_valid_q || rd_cmd_ready_i);
  assign cmd_gnt = rd_cmd_load ? (LANES'(1) << cmd_gnt_lane) : '0;

  always_comb begin
    cmd_next        = '0;
    cmd_next.stream = {CORE_IDX, cmd_gnt_lane};
    cmd_next.job_id = job_now[cmd_gnt_lane].job_id;
    if (aux_now[cmd_gnt_lane]) begin
      cmd_next.addr = job_now[cmd_gnt_lane].aux_addr;
      cmd_next.len  = LEN_W'(job_now[cmd_gnt_lane].aux_len);
    end else if (src_now[cmd_gnt_lane]) begin
      cmd_next.addr = job_now[cmd_gnt_lane].src_addr;
      cmd_next.len  = job_now[cmd_gnt_lane].src_len;
    end else begin
      cmd_next.addr      = cts_seq_cmd_i[cmd_gnt_lane].addr;
      cmd_next.len       = cts_seq_cmd_i[cmd_gnt_lane].len;
      cmd_next.spill     = cts_seq_cmd_i[cmd_gnt_lane].spill;
      cmd_next.spill_seq = cts_seq_cmd_i[cmd_gnt_lane].spill_seq;
    end
  end

  // Segment flags: set by a start, cleared when the segment's command is loaded (in the start
  // cycle too) or on a kill. A kill or a poisoned beat never meets a start of the same lane:
  // the controller starts a lane only after its job's STATUS, which waits for the drain.
  always_comb begin
    pend_aux_d = aux_now;
    pend_src_d = src_now;
    for (int l = 0; l < LANES; l++) begin
      if (cmd_gnt[l]) begin
        if (aux_now[l]) begin
          pend_aux_d[l] = 1'b0;
        end else if (src_now[l]) begin
          pend_src_d[l] = 1'b0;
        end
      end
      if (ctrl_seq_kill_i[l] || poison_now[l]) begin
        pend_aux_d[l] = 1'b0;
        pend_src_d[l] = 1'b0;
      end
    end
  end

  // Issued and completed segment counts; drain mode after a kill or poison.
  always_comb begin
    issued_d = issued_q;
    lasts_d  = lasts_q;
    drain_d  = drain_q;
    for (int l = 0; l < LANES; l++) begin
      if (beat_accept[l] && rd_meta_i[l].last) begin
        lasts_d[l] = lasts_q[l] + 1'b1;
      end
      if (ctrl_seq_kill_i[l] || poison_now[l]) begin
        drain_d[l] = 1'b1;
      end
      if (ctrl_seq_start_i[l]) begin
        issued_d[l] = '0;
        lasts_d[l]  = '0;
        drain_d[l]  = 1'b0;
      end
      // A command loaded in the start cycle is the job's first.
      if (cmd_gnt[l]) begin
        issued_d[l] = issued_d[l] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_aux_q     <= '0;
      pend_src_q     <= '0;
      drain_q        <= '0;
      to_cts_q       <= '0;
      issued_q       <= '0;
      lasts_q        <= '0;
      rd_cmd_valid_q <= 1'b0;
      rr_lane_q      <= 1'b0;
    end else begin
      pend_aux_q <= pend_aux_d;
      pend_src_q <= pend_src_d;
      drain_q    <= drain_d;
      for (int l = 0; l < LANES; l++) begin
        if (ctrl_seq_start_i[l]) begin
          to_cts_q[l] <= ctrl_seq_job_i.to_cts;
        end
      end
      issued_q <= issued_d;
      lasts_q  <= lasts_d;
      if (rd_cmd_load) begin
        rd_cmd_valid_q <= 1'b1;
        rr_lane_q      <= cmd_gnt_lane;
      end else if (rd_cmd_ready_i) begin
        rd_cmd_valid_q <= 1'b0;
      end
    end
  end

  // Datapath registers: loaded with enables, no reset needed.
  always_ff @(posedge clk_i) begin
    if (rd_cmd_load) begin
      rd_cmd_q <= cmd_next;
    end
    for (int l = 0; l < LANES; l++) begin
      if (ctrl_seq_start_i[l]) begin
        job_q[l] <= ctrl_seq_job_i;
      end
    end
  end

  assign rd_cmd_valid_o = rd_cmd_valid_q;
  assign rd_cmd_o       = rd_cmd_q;

  // -----------------------------------------------------------------------------------------
  // Read data: beat to 64-bit words, poison detection, drain
  // -----------------------------------------------------------------------------------------
  for (genvar l = 0; l < LANES; l++) begin : gen_lane
    logic              last_half;
    logic [WORD_W-1:0] word_data;
    logic [       3:0] word_bytes;
    logic [WORD_W-1:0] byte_mask;

    if (AXI_DATA_W == 128) begin : gen_split
      logic half_q;

      always_comb begin
        if (!half_q) begin
          word_data  = rd_data_i[l][WORD_W-1:0];
          word_bytes = (rd_meta_i[l].nbytes > 5'd8) ? 4'd8 : rd_meta_i[l].nbytes[3:0];
          last_half  = (rd_meta_i[l].nbytes <= 5'd8);
        end else begin
          word_data  = rd_data_i[l][AXI_DATA_W-1:WORD_W];
          word_bytes = 4'(rd_meta_i[l].nbytes - 5'd8);
          last_half  = 1'b1;
        end
      end

      // The upper half is taken in the cycle after the lower one; a poisoned or drained beat
      // never sets it.
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          half_q <= 1'b0;
        end else if ((drain_q[l] && !offer_stalled_q[l]) || poison_now[l]) begin
          half_q <= 1'b0;
        end else if (fifo_in_valid[l] && fifo_in_ready[l]) begin
          half_q <= !last_half;
        end
      end

      assign half_busy[l] = half_q;
    end else begin : gen_whole
      assign word_data    = rd_data_i[l];
      assign word_bytes   = rd_meta_i[l].nbytes[3:0];
      assign last_half    = 1'b1;
      assign half_busy[l] = 1'b0;
    end

    // Bytes at and above the count are zeroed so the padding unit can OR its pad bytes in.
    always_comb begin
      for (int b = 0; b < WORD_BYTES; b++) begin
        byte_mask[8*b+:8] = (4'(b) < word_bytes) ? 8'hFF : 8'h00;
      end
    end

    // A word offered to a full FIFO stays offered until taken, even after a kill: the FIFO is
    // popped while draining, so the offer completes within a cycle and is then discarded.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        offer_stalled_q[l] <= 1'b0;
      end else begin
        offer_stalled_q[l] <= fifo_in_valid[l] && !fifo_in_ready[l];
      end
    end

    assign poison_now[l] = rd_valid_i[l] && rd_meta_i[l].poison && !drain_q[l];
    assign fifo_in_valid[l] = rd_valid_i[l] && !rd_meta_i[l].poison &&
        (!drain_q[l] || offer_stalled_q[l]);
    assign fifo_in_word[l].data = word_data & byte_mask;
    assign fifo_in_word[l].nbytes = word_bytes;
    assign fifo_in_word[l].last = rd_meta_i[l].last && last_half;

    assign rd_ready_o[l] = (drain_q[l] && !offer_stalled_q[l]) || poison_now[l] ||
        (fifo_in_ready[l] && last_half);
    assign beat_accept[l] = rd_valid_i[l] && rd_ready_o[l];

    hce_sync_fifo #(
        .WIDTH(BYTE_WORD_W),
        .DEPTH(WORD_FIFO_DEPTH)
    ) u_word_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (fifo_in_valid[l]),
        .in_ready_o (fifo_in_ready[l]),
        .in_data_i  (fifo_in_word[l]),
        .out_valid_o(fifo_out_valid[l]),
        .out_ready_i(fifo_out_ready[l]),
        .out_data_o (seq_pad_word_o[l]),
        .count_o    (fifo_count[l])
    );

    // Drained words are popped here and never offered. A to_cts job's words go to the chain
    // and tree sequencer only.
    assign fifo_out_ready[l] = drain_q[l] ||
        (to_cts_q[l] ? seq_cts_ready_i[l] : seq_pad_ready_i[l]);
    assign seq_pad_valid_o[l] = fifo_out_valid[l] && !drain_q[l] && !to_cts_q[l];
    assign seq_cts_valid_o[l] = fifo_out_valid[l] && !drain_q[l] && to_cts_q[l];
    assign seq_cts_word_o[l] = seq_pad_word_o[l];

    assign seq_ctrl_poison_o[l] = poison_now[l];
    assign seq_ctrl_bus_err_o[l] = rd_meta_i[l].bus_err;
    assign seq_ctrl_idle_o[l] = !pend_aux_q[l] && !pend_src_q[l] && (issued_q[l] == lasts_q[l]) &&
        (fifo_count[l] == '0) && !half_busy[l];
  end

endmodule
