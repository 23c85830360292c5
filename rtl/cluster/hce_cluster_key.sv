// hce_cluster_key: key-store port of one core cluster (both lanes).
// Function : per lane, sends ACQUIRE when the lane accepts an HMAC or KMAC job, FETCH before
//            each key prefix and RELEASE when the lane's hold ends (its job's key use is over
//            or the job was killed, then only once the ACQUIRE answer is in and the lane's
//            FETCH beats have passed). One request register serves both lanes, round-robin
//            between lanes with a request; a lane's requests leave in its own order (ACQUIRE,
//            FETCH, RELEASE); a KMAC lane's FETCH waits for lane_key_due_i, so its key beats
//            (and the slot's stream) do not wait in the cluster while the customization string
//            is read. Answers come back in request order, tagged with the lane, and are
//            registered. Key beats pass a two-entry beat buffer (registered valid, data and
//            ready on both sides; an entry is zeroed when it is taken) to the padding unit's
//            key port by their lane; beats of a killed lane, and a beat with err, are taken at
//            the buffer head and dropped. A zeroize of a held slot (key_kill_i) and a beat with
//            err are kill events of the lane. MASKED_KECCAK: each beat's key share 1 passes the
//            buffer beside it (zeroed alike) to the padding unit's share-1 key input.
// Latency  : a request is on key_req_o in the cycle after its event at the earliest; an
//            answer reaches the lane control one cycle after key_rsp_valid_i; a key beat is
//            offered to the padding unit one cycle after it is taken from the key store; kill
//            events are registered (one cycle).
// Handshake: valid/ready on the request register and the key beats; key_beat_ready_o is a
//            flop (the buffer's second entry is free); the answer has no ready.
module hce_cluster_key
  import hce_pkg::*;
  import hce_cluster_pkg::*;
#(
    parameter bit MASKED_KECCAK = 0  // key beats carry share 1
) (
    input logic clk_i,  // eclk
    input logic rst_ni,  // active low
    // Lane control
    input logic [LANES-1:0] lane_acquire_i,  // MAC job accepted
    input logic [KEY_ID_W-1:0] lane_slot_i,  // ... its key slot
    input hce_op_e lane_jop_i,  // ... its operation
    input hce_alg_e lane_alg_i,  // ... its algorithm
    input logic lane_masked_i,  // ... its masked flag
    input logic [LANES-1:0] lane_fetch_i,  // key prefix starts
    input logic [LANES-1:0] lane_key_due_i,  // KMAC: padding reaches the key group
    input logic [LANES-1:0] lane_end_i,  // key use is over
    input logic [LANES-1:0] lane_kill_i,  // job killed (level)
    output logic [LANES-1:0] key_rsp_valid_o,  // answer (pulse)
    output hce_status_e [LANES-1:0] key_rsp_status_o,  // ... status
    output logic [LANES-1:0][KEY_BYTES_W-1:0] key_rsp_len_o,  // ... key bytes
    output logic [LANES-1:0][7:0] key_rsp_gen_o,  // ... generation
    output logic [LANES-1:0] key_zeroized_o,  // held slot zeroized
    output logic [LANES-1:0] key_ecc_o,  // beat with err
    output logic [LANES-1:0] key_idle_o,  // nothing pending
    // Key store
    output logic key_req_valid_o,  // request offered
    input logic key_req_ready_i,  // request taken
    output hce_key_req_t key_req_o,  // request
    input logic key_rsp_valid_i,  // ACQUIRE answer
    input hce_key_rsp_t key_rsp_i,  // ... payload
    input logic key_beat_valid_i,  // key beat offered
    output logic key_beat_ready_o,  // key beat taken
    input hce_key_beat_t key_beat_i,  // key beat
    input logic [WORD_W-1:0] key_beat_data1_i,  // its key share 1 (MASKED_KECCAK)
    input logic [LANES-1:0] key_kill_i,  // holder's slot pending
    // Padding unit key port
    output logic key_pad_valid_o,  // key word offered
    input logic key_pad_ready_i,  // key word taken
    output hce_key_word_t key_pad_word_o,  // key word, lane tag
    output logic [WORD_W-1:0] key_pad_data1_o  // its key share 1
);

  // Per-lane request state. acq: ACQUIRE to send; wait: answer due; hold: the lane holds the
  // slot (OK answer, RELEASE not yet sent); fetch: FETCH to send; beats: FETCH sent, its last
  // beat not yet passed; ended: the hold ends (RELEASE once the beats have passed).
  logic [LANES-1:0] acq_q;
  logic [LANES-1:0] wait_q;
  logic [LANES-1:0] hold_q;
  logic [LANES-1:0] fetch_q;
  logic [LANES-1:0] beats_q;
  logic [LANES-1:0] ended_q;
  logic [LANES-1:0] due_q;  // KMAC: the padding unit is at the key group
  logic [LANES-1:0][KEY_ID_W-1:0] slot_q;
  hce_op_e [LANES-1:0] jop_q;
  hce_alg_e [LANES-1:0] alg_q;
  logic [LANES-1:0] masked_q;
  logic [LANES-1:0][KEY_BYTES_W-1:0] len_q;

  logic [LANES-1:0] rel_want;
  logic [LANES-1:0] want;
  logic [LANES-1:0] pick;
  logic rr_q;
  logic req_free;
  logic req_valid_q;
  hce_key_req_t req_q;
  hce_key_req_t req_next;
  logic [LANES-1:0] sent_acq;
  logic [LANES-1:0] sent_fetch;
  logic [LANES-1:0] sent_rel;
  logic [LANES-1:0] rsp_lane;
  logic [LANES-1:0] rsp_valid_q;
  hce_status_e rsp_status_q;
  logic [KEY_BYTES_W-1:0] rsp_len_q;
  logic [7:0] rsp_gen_q;
  logic beat_drop;
  logic beat_xfer;
  logic [LANES-1:0] beat_lane;
  logic [LANES-1:0] zeroized_q;
  logic [LANES-1:0] ecc_q;

  // -----------------------------------------------------------------------------------------
  // Request register: one lane per cycle, round-robin
  // -----------------------------------------------------------------------------------------
  for (genvar l = 0; l < LANES; l++) begin : gen_want
    // RELEASE after the answer (an OK answer to a killed lane's ACQUIRE is released too) and
    // after the lane's FETCH beats, so the store never streams a key to a released lane.
    assign rel_want[l] = hold_q[l] && (ended_q[l] || lane_kill_i[l]) && !fetch_q[l] && !beats_q[l];
    // A FETCH waits for the previous one's beats (HMAC fetches twice).
    assign want[l] = acq_q[l] || (fetch_q[l] && !beats_q[l] && !lane_kill_i[l] &&
        ((jop_q[l] != OP_KMAC) || due_q[l] || lane_key_due_i[l])) || rel_want[l];
  end

  assign req_free = !req_valid_q || key_req_ready_i;

  always_comb begin
    pick = '0;
    if (req_free) begin
      if (want[0] && (!want[1] || !rr_q)) begin
        pick[0] = 1'b1;
      end else if (want[1]) begin
        pick[1] = 1'b1;
      end
    end
  end

  always_comb begin
    req_next = '0;
    for (int unsigned l = 0; l < LANES; l++) begin
      if (pick[l]) begin
        req_next.lane = LANE_ID_W'(l);
        req_next.slot = slot_q[l];
        req_next.jop = jop_q[l];
        req_next.alg = alg_q[l];
        req_next.masked = masked_q[l];
        if (acq_q[l]) begin
          req_next.op = KEY_REQ_ACQUIRE;
        end else if (rel_want[l]) begin
          req_next.op = KEY_REQ_RELEASE;
        end else begin
          req_next.op = KEY_REQ_FETCH;
        end
      end
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : gen_sent
    assign sent_acq[l]   = pick[l] && acq_q[l];
    assign sent_rel[l]   = pick[l] && !acq_q[l] && rel_want[l];
    assign sent_fetch[l] = pick[l] && !acq_q[l] && !rel_want[l];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      rr_q        <= 1'b0;
    end else begin
      if (pick != '0) begin
        req_valid_q <= 1'b1;
        rr_q        <= pick[0];
      end else if (key_req_ready_i) begin
        req_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick != '0) begin
      req_q <= req_next;
    end
  end

  assign key_req_valid_o = req_valid_q;
  assign key_req_o       = req_q;

  // -----------------------------------------------------------------------------------------
  // Answers and beats
  // -----------------------------------------------------------------------------------------
  assign rsp_lane        = key_rsp_valid_i ? (LANES'(1) << key_rsp_i.lane) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= '0;
    end else begin
      rsp_valid_q <= rsp_lane;
    end
  end

  always_ff @(posedge clk_i) begin
    if (key_rsp_valid_i) begin
      rsp_status_q <= key_rsp_i.status;
      rsp_len_q    <= key_rsp_i.len;
      rsp_gen_q    <= key_rsp_i.gen;
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : gen_rsp
    assign key_rsp_valid_o[l]  = rsp_valid_q[l];
    assign key_rsp_status_o[l] = rsp_status_q;
    assign key_rsp_len_o[l]    = rsp_len_q;
    assign key_rsp_gen_o[l]    = rsp_gen_q;
  end

  // Beat buffer: head entry (bh) offered to the padding unit, skid entry (bs) filled only while
  // the head is held. The key store sees a registered ready and the padding unit a registered
  // beat, so no combinational path runs from the key store's beat FIFO into the padding unit's
  // counters. An entry that empties is zeroed in the same edge: no key byte stays in the
  // buffer after it has been passed on.
  logic          bh_valid_q;
  hce_key_beat_t bh_q;
  logic          bs_valid_q;
  hce_key_beat_t bs_q;
  logic          bh_load;
  logic          bs_load;
  logic          beat_in_xfer;
  logic          beat_out_xfer;

  assign key_beat_ready_o = !bs_valid_q;
  assign beat_in_xfer     = key_beat_valid_i && !bs_valid_q;
  assign bh_load          = !bh_valid_q || beat_out_xfer;
  assign bs_load          = bs_valid_q ? bh_load : (beat_in_xfer && !bh_load);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bh_valid_q <= 1'b0;
      bs_valid_q <= 1'b0;
      bh_q       <= '0;
      bs_q       <= '0;
    end else begin
      if (bh_load) begin
        bh_valid_q <= bs_valid_q || beat_in_xfer;
        bh_q       <= bs_valid_q ? bs_q : (beat_in_xfer ? key_beat_i : '0);
      end
      if (bs_load) begin
        bs_valid_q <= !bs_valid_q;
        bs_q       <= bs_valid_q ? '0 : key_beat_i;
      end
    end
  end

  // Share 1 of the buffered beats, loaded and zeroed with the entries above.
  if (MASKED_KECCAK) begin : gen_share1
    logic [WORD_W-1:0] bh1_q;
    logic [WORD_W-1:0] bs1_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bh1_q <= '0;
        bs1_q <= '0;
      end else begin
        if (bh_load) begin
          bh1_q <= bs_valid_q ? bs1_q : (beat_in_xfer ? key_beat_data1_i : '0);
        end
        if (bs_load) begin
          bs1_q <= bs_valid_q ? '0 : key_beat_data1_i;
        end
      end
    end

    assign key_pad_data1_o = bh1_q;
  end else begin : gen_no_share1
    logic unused_data1;

    assign unused_data1    = ^key_beat_data1_i;
    assign key_pad_data1_o = '0;
  end

  // A killed lane's beats, and a beat whose word was uncorrectable, never reach the padding
  // unit: the lane's padding is flushed by the kill, so it would never take them.
  assign beat_lane = LANES'(1) << bh_q.lane;
  assign beat_drop = bh_q.err || ((lane_kill_i & beat_lane) != '0);
  assign key_pad_valid_o = bh_valid_q && !beat_drop;
  assign beat_out_xfer = bh_valid_q && (beat_drop || key_pad_ready_i);
  assign beat_xfer = beat_out_xfer;

  always_comb begin
    key_pad_word_o             = '0;
    key_pad_word_o.lane        = bh_q.lane;
    key_pad_word_o.word.data   = bh_q.data;
    key_pad_word_o.word.nbytes = bh_q.nbytes;
    key_pad_word_o.word.last   = bh_q.last;
  end

  // -----------------------------------------------------------------------------------------
  // Lane state
  // -----------------------------------------------------------------------------------------
  for (genvar l = 0; l < LANES; l++) begin : gen_lane
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        acq_q[l]      <= 1'b0;
        wait_q[l]     <= 1'b0;
        hold_q[l]     <= 1'b0;
        fetch_q[l]    <= 1'b0;
        beats_q[l]    <= 1'b0;
        ended_q[l]    <= 1'b0;
        due_q[l]      <= 1'b0;
        zeroized_q[l] <= 1'b0;
        ecc_q[l]      <= 1'b0;
      end else begin
        if (lane_acquire_i[l]) begin
          acq_q[l]   <= 1'b1;
          ended_q[l] <= 1'b0;
        end else if (sent_acq[l]) begin
          acq_q[l]  <= 1'b0;
          wait_q[l] <= 1'b1;
        end
        if (rsp_valid_q[l]) begin
          wait_q[l] <= 1'b0;
          hold_q[l] <= (rsp_status_q == ST_OK);
        end else if (sent_rel[l]) begin
          hold_q[l] <= 1'b0;
        end
        if (lane_end_i[l]) begin
          ended_q[l] <= 1'b1;
        end
        if (lane_acquire_i[l] || sent_fetch[l] || lane_kill_i[l]) begin
          due_q[l] <= 1'b0;
        end else if (lane_key_due_i[l]) begin
          due_q[l] <= 1'b1;
        end
        // A kill cancels a FETCH not yet sent.
        if (lane_fetch_i[l]) begin
          fetch_q[l] <= 1'b1;
        end else if (sent_fetch[l] || lane_kill_i[l]) begin
          fetch_q[l] <= 1'b0;
        end
        // An empty key streams no beat.
        if (sent_fetch[l]) begin
          beats_q[l] <= (len_q[l] != '0);
        end else if (beat_xfer && beat_lane[l] && bh_q.last) begin
          beats_q[l] <= 1'b0;
        end
        zeroized_q[l] <= hold_q[l] && !ended_q[l] && key_kill_i[l];
        ecc_q[l] <= beat_xfer && beat_lane[l] && bh_q.err;
      end
    end

    always_ff @(posedge clk_i) begin
      if (lane_acquire_i[l]) begin
        slot_q[l] <= lane_slot_i;
        jop_q[l] <= lane_jop_i;
        alg_q[l] <= lane_alg_i;
        masked_q[l] <= lane_masked_i;
      end
      if (rsp_valid_q[l]) begin
        len_q[l] <= rsp_len_q;
      end
    end

    // Idle once the lane's last request (its RELEASE) has been taken by the key store.
    assign key_idle_o[l] = !acq_q[l] && !wait_q[l] && !hold_q[l] && !fetch_q[l] &&
        !beats_q[l] && !(req_valid_q && (req_q.lane == LANE_ID_W'(l)));
  end

  assign key_zeroized_o = zeroized_q;
  assign key_ecc_o      = ecc_q;

endmodule
