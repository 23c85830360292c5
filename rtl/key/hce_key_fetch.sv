// hce_key_fetch: FETCH streams of the key store (eclk), one per cluster.
// Function : a FETCH taken for cluster c starts its stream: ceil(len / 8) reads of the slot's
//            words in order (none for an empty key). The streams share the RAM read port
//            round-robin, one read per cycle in all, and each issues only while its beat FIFO
//            has room for the reads in flight. A read result becomes a hce_key_beat_t (bytes at
//            and above nbytes masked to zero, last on the final word, err on an uncorrectable
//            word) in the cluster's beat FIFO (hce_key_beat_fifo, whose entries are zeroed
//            as beats leave). A stream without the right to the key (blind) reads nothing into
//            its beats: they carry zero. An uncorrectable word of a stream with the right
//            pulses ecc_inval_o for its slot. A stream stays active until its last read has
//            returned. MASKED_KECCAK: the RAM of share 1 is read with share 0's; a masked
//            job's stream carries share 0 in the beat and share 1 beside it, an unmasked job's
//            the XOR of the two in the beat and zero beside it; either share's uncorrectable word
//            sets err.
// Latency  : FETCH taken in cycle t, first read in t + 1 at the earliest, beat on beat_*_o in
//            t + 4 (RAM cycle, registered decode, FIFO).
// Handshake: rd_req_o is an offer, rd_gnt_i takes it; beat_* valid/ready per cluster.
module hce_key_fetch
  import hce_pkg::*;
#(
    parameter int unsigned NUM_KEYS = 16,
    parameter int unsigned NUM_CORES = 4,
    parameter bit MASKED_KECCAK = 0,  // two key shares (share-1 RAM port, beats)
    localparam int unsigned SlotW = $clog2(NUM_KEYS),
    localparam int unsigned PortW = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1,
    localparam int unsigned RamAddrW = SlotW + 3
) (
    input  logic                                        clk_i,           // eclk
    input  logic                                        rst_ni,          // reset, active low
    // Start of a stream
    input  logic                                        start_i,         // FETCH taken
    input  logic          [      PortW-1:0]             start_port_i,    // its cluster
    input  logic          [  LANE_ID_W-1:0]             start_lane_i,    // its lane
    input  logic          [      SlotW-1:0]             start_slot_i,    // its slot
    input  logic          [KEY_BYTES_W-1:0]             start_len_i,     // key bytes (<= 64)
    input  logic                                        start_blind_i,   // beats carry zero
    input  logic                                        start_masked_i,  // masked job's FETCH
    output logic          [  NUM_CORES-1:0]             active_o,        // stream per cluster
    output logic          [  NUM_CORES-1:0][ SlotW-1:0] active_slot_o,   // its slot
    // RAM read port
    output logic                                        rd_req_o,        // a read is due
    output logic          [   RamAddrW-1:0]             rd_addr_o,       // its word address
    input  logic                                        rd_gnt_i,        // read issued
    input  logic                                        rd_valid_i,      // a read result
    input  logic          [     WORD_W-1:0]             rd_data_i,       // corrected word
    input  logic                                        rd_uncorr_i,     // uncorrectable word
    input  logic          [     WORD_W-1:0]             rd_data1_i,      // share 1's word
    input  logic                                        rd_uncorr1_i,    // share 1 uncorrectable
    // Uncorrectable word of a stream with the right to the key
    output logic                                        ecc_inval_o,     // invalidate the slot
    output logic          [      SlotW-1:0]             ecc_slot_o,      // its slot
    // Beats per cluster
    output logic          [  NUM_CORES-1:0]             beat_valid_o,    // beat offered
    input  logic          [  NUM_CORES-1:0]             beat_ready_i,    // beat taken
    output hce_key_beat_t [  NUM_CORES-1:0]             beat_o,          // beat
    output logic          [  NUM_CORES-1:0][WORD_W-1:0] beat_data1_o     // its share 1
);

  if (NUM_KEYS < 2 || NUM_KEYS > MAX_KEYS) begin : gen_err_keys
    $error("hce_key_fetch: NUM_KEYS must be 2..16");
  end
  if (NUM_CORES < 1 || NUM_CORES > MAX_CORES) begin : gen_err_cores
    $error("hce_key_fetch: NUM_CORES must be 1..4");
  end

  // Beat FIFO per cluster: four entries hold the two reads in flight of the RAM latency and
  // let a stream read back to back while its cluster takes one beat per cycle.
  localparam int unsigned FifoDepth = 4;
  localparam int unsigned CntW = $clog2(FifoDepth + 1);

  // Stream state
  logic [NUM_CORES-1:0]                  act_q;
  logic [NUM_CORES-1:0][  LANE_ID_W-1:0] lane_q;
  logic [NUM_CORES-1:0][      SlotW-1:0] slot_q;
  logic [NUM_CORES-1:0][KEY_BYTES_W-1:0] len_q;
  logic [NUM_CORES-1:0]                  blind_q;
  logic [NUM_CORES-1:0]                  masked_q;
  logic [NUM_CORES-1:0][            3:0] iss_q;  // words issued
  logic [NUM_CORES-1:0][            3:0] nw_q;  // words of the key
  logic [NUM_CORES-1:0][            1:0] infl_q;  // reads in flight
  logic [NUM_CORES-1:0][       CntW-1:0] fifo_cnt;
  logic [NUM_CORES-1:0]                  elig;
  logic [NUM_CORES-1:0]                  gnt;
  logic [    PortW-1:0]                  gnt_idx;
  logic                                  issue;
  logic [          3:0]                  start_nw;

  // Words of a key of start_len_i bytes: ceil(len / 8), at most 8.
  assign start_nw = 4'((start_len_i + KEY_BYTES_W'(7)) >> 3);

  // ---------------------------------------------------------------------------------------------
  // Read issue: round robin among streams with a word left and room for its beat
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      elig[c] = act_q[c] && (iss_q[c] != nw_q[c]) &&
          ((32'(fifo_cnt[c]) + 32'(infl_q[c])) < FifoDepth);
    end
  end

  hce_rr_arb #(
      .N(NUM_CORES)
  ) u_rr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (elig),
      .accept_i (rd_gnt_i),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx)
  );

  assign rd_req_o  = |elig;
  assign rd_addr_o = {slot_q[gnt_idx], iss_q[gnt_idx][2:0]};
  assign issue     = rd_gnt_i && rd_req_o;

  // ---------------------------------------------------------------------------------------------
  // Read tags through the RAM's two cycles
  // ---------------------------------------------------------------------------------------------
  logic                   tag_v_s1_q;
  logic                   tag_v_s2_q;
  logic [      PortW-1:0] tag_port_s1_q;
  logic [      PortW-1:0] tag_port_s2_q;
  logic [            3:0] tag_nb_s1_q;
  logic [            3:0] tag_nb_s2_q;
  logic                   tag_last_s1_q;
  logic                   tag_last_s2_q;
  logic                   tag_blind_s1_q;
  logic                   tag_blind_s2_q;
  logic                   tag_masked_s1_q;
  logic                   tag_masked_s2_q;
  logic [KEY_BYTES_W-1:0] iss_rem;  // key bytes from the issued word on
  logic [            3:0] iss_nb;
  logic                   ret;  // a result of a stream read in this cycle
  logic [      PortW-1:0] ret_port;

  assign iss_rem = len_q[gnt_idx] - KEY_BYTES_W'({iss_q[gnt_idx][2:0], 3'b000});
  assign iss_nb  = (iss_rem >= KEY_BYTES_W'(8)) ? 4'd8 : iss_rem[3:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_v_s1_q <= 1'b0;
      tag_v_s2_q <= 1'b0;
    end else begin
      tag_v_s1_q <= issue;
      tag_v_s2_q <= tag_v_s1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      tag_port_s1_q  <= gnt_idx;
      tag_nb_s1_q    <= iss_nb;
      tag_last_s1_q  <= (iss_q[gnt_idx] + 4'd1) == nw_q[gnt_idx];
      tag_blind_s1_q <= blind_q[gnt_idx];
      tag_masked_s1_q <= masked_q[gnt_idx];
    end
    if (tag_v_s1_q) begin
      tag_port_s2_q  <= tag_port_s1_q;
      tag_nb_s2_q    <= tag_nb_s1_q;
      tag_last_s2_q  <= tag_last_s1_q;
      tag_blind_s2_q <= tag_blind_s1_q;
      tag_masked_s2_q <= tag_masked_s1_q;
    end
  end

  assign ret      = tag_v_s2_q;
  assign ret_port = tag_port_s2_q;

  // Beat data of the returning read: a masked job's two shares apart, an unmasked job's key
  // (the XOR of the shares) in share 0 (MASKED_KECCAK; otherwise share 0 is the key).
  logic [WORD_W-1:0] share0;
  logic [WORD_W-1:0] share1;

  if (MASKED_KECCAK) begin : gen_shares
    // Share 1 is gated off before the XOR for a masked job, so no gate ever sees both shares
    // of a masked job's key word (a multiplexer after the XOR would still switch with it).
    logic [WORD_W-1:0] share1_join;

    assign share1_join = rd_data1_i & {WORD_W{!tag_masked_s2_q}};
    assign share0      = rd_data_i ^ share1_join;
    assign share1      = rd_data1_i & {WORD_W{tag_masked_s2_q}};
  end else begin : gen_no_shares
    logic unused_share1;

    assign unused_share1 = ^{rd_data1_i, rd_uncorr1_i, tag_masked_s2_q};
    assign share0        = rd_data_i;
    assign share1        = '0;
  end

  // ---------------------------------------------------------------------------------------------
  // Stream registers
  // ---------------------------------------------------------------------------------------------
  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_stream
    logic start_c;
    logic issue_c;
    logic ret_c;

    assign start_c = start_i && (start_port_i == PortW'(c)) && (start_nw != 4'd0);
    assign issue_c = issue && gnt[c];
    assign ret_c   = ret && (ret_port == PortW'(c));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        act_q[c]  <= 1'b0;
        iss_q[c]  <= '0;
        infl_q[c] <= '0;
      end else begin
        if (start_c) begin
          act_q[c] <= 1'b1;
        end else if (ret_c && tag_last_s2_q) begin
          act_q[c] <= 1'b0;
        end
        if (start_c) begin
          iss_q[c] <= '0;
        end else if (issue_c) begin
          iss_q[c] <= iss_q[c] + 4'd1;
        end
        infl_q[c] <= infl_q[c] + 2'(issue_c) - 2'(ret_c);
      end
    end

    always_ff @(posedge clk_i) begin
      if (start_c) begin
        lane_q[c]  <= start_lane_i;
        slot_q[c]  <= start_slot_i;
        len_q[c]   <= start_len_i;
        nw_q[c]    <= start_nw;
        blind_q[c] <= start_blind_i;
        masked_q[c] <= start_masked_i;
      end
    end

    // Beat of a returning read: bytes at and above nbytes are zero, a blind stream's are all
    // zero. The credit check at issue keeps the FIFO from overflowing.
    hce_key_beat_t              beat_in;
    logic          [WORD_W-1:0] beat_keep;

    always_comb begin
      for (int unsigned b = 0; b < WORD_BYTES; b++) begin
        beat_keep[8*b+:8] = (!tag_blind_s2_q && (4'(b) < tag_nb_s2_q)) ? 8'hFF : 8'h00;
      end
    end

    always_comb begin
      beat_in        = '0;
      beat_in.lane   = lane_q[c];
      beat_in.nbytes = tag_nb_s2_q;
      beat_in.last   = tag_last_s2_q;
      beat_in.err    = !tag_blind_s2_q && (rd_uncorr_i || (MASKED_KECCAK && rd_uncorr1_i));
      beat_in.data   = share0 & beat_keep;
    end

    hce_key_beat_fifo #(
        .DEPTH (FifoDepth),
        .SHARE1(MASKED_KECCAK)
    ) u_beat_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (ret_c),
        .in_i       (beat_in),
        .in_data1_i (share1 & beat_keep),
        .out_valid_o(beat_valid_o[c]),
        .out_ready_i(beat_ready_i[c]),
        .out_o      (beat_o[c]),
        .out_data1_o(beat_data1_o[c]),
        .count_o    (fifo_cnt[c])
    );
  end

  assign active_o = act_q;
  assign active_slot_o = slot_q;

  // The result in this cycle is the stream read tagged two cycles ago.
  assign ecc_inval_o   = ret && rd_valid_i && !tag_blind_s2_q &&
      (rd_uncorr_i || (MASKED_KECCAK && rd_uncorr1_i));
  assign ecc_slot_o = slot_q[ret_port];

endmodule
