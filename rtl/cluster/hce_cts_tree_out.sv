// hce_cts_tree_out: output bursts of the tree sequencer (spill bursts and the one-leaf root).
// Function : a spill burst is one header word (spill, spill_hdr, the scratch address in
//            data[ADDR_W-1:0], the core above it) and NODE_WORDS DATA words with spill set:
//            the node's words read from its stack slot, zero words after them, burst_end on
//            the last; the slot is freed once its last read is issued. The root of a one-leaf
//            tree is the leaf's node_len bytes as DATA words (byte count on the final word,
//            burst_end on it), then done_o. A burst once started is always finished, also after
//            a kill (the cluster's output mux passes a started spill burst whole).
// Latency  : first word on out_o 1 cycle after the start (spill header) or 3 cycles (root);
//            then one word per cycle while the output mux takes them.
// Handshake: start_i only while busy_o is low. out_* valid/ready, payload from flops and the
//            read FIFO head; RAM reads against a FIFO credit. err_o pulses once per burst on a
//            word with a double-bit error (the burst goes on with the corrected-as-possible
//            word).
module hce_cts_tree_out
  import hce_pkg::*;
#(
    parameter int unsigned CORE_ID = 0,
    parameter int unsigned STACK_ENTRIES = 64,
    parameter int unsigned NODE_WORDS = 8,
    localparam int unsigned SLOT_W = $clog2(STACK_ENTRIES),
    localparam int unsigned WIDX_W = $clog2(NODE_WORDS),
    localparam int unsigned RAM_ADDR_W = SLOT_W + WIDX_W
) (
    input  logic                           clk_i,         // eclk
    input  logic                           rst_ni,        // async reset, active low
    // Job constants
    input  logic          [  JOB_ID_W-1:0] job_id_i,      // job of the words
    input  logic          [           7:0] node_len_i,    // node bytes, 1..8*NODE_WORDS
    // Start
    input  logic                           start_i,       // start a burst (busy_o low)
    input  logic                           root_i,        // 1: root output, 0: spill burst
    input  logic          [    SLOT_W-1:0] slot_i,        // slot of the node
    input  logic          [    ADDR_W-1:0] addr_i,        // spill: scratch address
    output logic                           busy_o,        // a burst is running
    // Node-stack reads
    output logic                           rd_req_o,      // read request
    output logic          [RAM_ADDR_W-1:0] rd_addr_o,     // word address
    input  logic                           rd_gnt_i,      // read issued
    input  logic                           rd_valid_i,    // result of a read of this port
    input  logic          [    WORD_W-1:0] rd_data_i,     // corrected word
    input  logic                           rd_uncorr_i,   // double-bit error
    input  logic          [          15:0] rd_addr_i,     // word address of the result
    // Slot release
    output logic                           free_valid_o,  // pulse: spilled slot read out
    output logic          [    SLOT_W-1:0] free_slot_o,   // the slot
    // Output words
    output logic                           out_valid_o,   // word offered
    input  logic                           out_ready_i,   // word taken
    output hce_out_word_t                  out_o,         // word
    output logic                           done_o,        // pulse: root output sent
    // Errors
    output logic                           err_o,         // pulse: uncorrectable word
    output logic          [          15:0] err_addr_o     // its RAM word address
);

  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned FIFO_CNT_W = $clog2(FIFO_DEPTH + 1);
  localparam logic [CORE_ID_W-1:0] CORE_IDX = CORE_ID_W'(CORE_ID);
  localparam logic [WIDX_W-1:0] LAST_WORD = WIDX_W'(NODE_WORDS - 1);

  if (CORE_ID >= MAX_CORES) begin : gen_err_core_id
    $error("hce_cts_tree_out: CORE_ID must be below MAX_CORES");
  end
  if (NODE_WORDS != SPILL_BURST_WORDS) begin : gen_err_node_words
    $error("hce_cts_tree_out: NODE_WORDS must be SPILL_BURST_WORDS");
  end

  logic [WIDX_W-1:0] node_last_w;
  logic [3:0] node_tail;
  logic active_q;
  logic root_q;
  logic hdr_q;
  logic [SLOT_W-1:0] slot_q;
  logic [ADDR_W-1:0] addr_q;
  logic rd_active_q;
  logic [WIDX_W-1:0] rd_w_q;
  logic [2:0] inflight_q;
  logic [2:0] inflight_d;
  logic [WIDX_W-1:0] ow_q;
  logic err_seen_q;
  logic f_out_valid;
  logic f_out_ready;
  logic [WORD_W-1:0] f_out_data;
  logic [FIFO_CNT_W-1:0] f_count;
  logic from_ram;
  logic word_last;
  logic xfer;
  hce_out_word_t word;

  assign node_last_w = WIDX_W'((node_len_i - 8'd1) >> 3);
  assign node_tail = (node_len_i[2:0] == 3'd0) ? 4'd8 : {1'b0, node_len_i[2:0]};

  // ---------------------------------------------------------------------------------------------
  // Reads of the node's words against the FIFO credit
  // ---------------------------------------------------------------------------------------------
  assign rd_req_o = rd_active_q & (({1'b0, inflight_q} + 4'(f_count)) < 4'(FIFO_DEPTH));
  assign rd_addr_o = {slot_q, rd_w_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_active_q <= 1'b0;
      rd_w_q      <= '0;
    end else if (start_i) begin
      rd_active_q <= 1'b1;
      rd_w_q      <= '0;
    end else if (rd_gnt_i) begin
      rd_w_q <= rd_w_q + 1'b1;
      if (rd_w_q == node_last_w) begin
        rd_active_q <= 1'b0;
      end
    end
  end

  assign free_valid_o = rd_gnt_i & (rd_w_q == node_last_w) & ~root_q;
  assign free_slot_o  = slot_q;

  always_comb begin
    inflight_d = inflight_q;
    if (rd_gnt_i) begin
      inflight_d = inflight_d + 3'd1;
    end
    if (rd_valid_i) begin
      inflight_d = inflight_d - 3'd1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_d;
    end
  end

  hce_sync_fifo #(
      .WIDTH(WORD_W),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rd_valid_i),
      .in_ready_o (),
      .in_data_i  (rd_data_i),
      .out_valid_o(f_out_valid),
      .out_ready_i(f_out_ready),
      .out_data_o (f_out_data),
      .count_o    (f_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_seen_q <= 1'b0;
    end else if (start_i) begin
      err_seen_q <= 1'b0;
    end else if (rd_valid_i && rd_uncorr_i) begin
      err_seen_q <= 1'b1;
    end
  end

  assign err_o      = rd_valid_i & rd_uncorr_i & ~err_seen_q;
  assign err_addr_o = rd_addr_i;

  // ---------------------------------------------------------------------------------------------
  // Output words
  // ---------------------------------------------------------------------------------------------
  assign from_ram   = ~hdr_q & (ow_q <= node_last_w);
  assign word_last  = root_q ? (ow_q == node_last_w) : (~hdr_q & (ow_q == LAST_WORD));

  always_comb begin
    word        = '0;
    word.kind   = OUT_DATA;
    word.job_id = job_id_i;
    word.status = ST_OK;
    word.nbytes = 4'd8;
    if (hdr_q) begin
      word.data      = WORD_W'({CORE_IDX, addr_q});
      word.spill     = 1'b1;
      word.spill_hdr = 1'b1;
    end else begin
      word.data      = from_ram ? f_out_data : '0;
      word.spill     = ~root_q;
      word.burst_end = word_last;
      if (root_q && word_last) begin
        word.nbytes = node_tail;
      end
    end
  end

  assign out_valid_o = active_q & (~from_ram | f_out_valid);
  assign out_o       = word;
  assign xfer        = out_valid_o & out_ready_i;
  assign f_out_ready = xfer & from_ram;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      root_q   <= 1'b0;
      hdr_q    <= 1'b0;
      ow_q     <= '0;
    end else if (start_i) begin
      active_q <= 1'b1;
      root_q   <= root_i;
      hdr_q    <= ~root_i;
      ow_q     <= '0;
    end else if (xfer) begin
      if (hdr_q) begin
        hdr_q <= 1'b0;
      end else begin
        ow_q <= ow_q + 1'b1;
        if (word_last) begin
          active_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      slot_q <= slot_i;
      addr_q <= addr_i;
    end
  end

  assign done_o = xfer & root_q & word_last;
  assign busy_o = active_q | rd_active_q | (inflight_q != '0) | f_out_valid;

endmodule
