// hce_key_load: load and zeroize engine of the key store (eclk).
// Function : takes the operations of the key-load FIFO in order. An operation on a slot at or
//            above NUM_KEYS is taken and dropped. Otherwise its slot is pending from the cycle
//            after it reached the FIFO head (new ACQUIREs are refused, holders are killed), and
//            one cycle later it is either written, when its slot has no holder and no FETCH
//            stream, or set aside so that later operations on other slots go on: a zeroize as
//            the slot's waiting-zeroize bit (no key bits), a load into the one parked-load
//            register. A set-aside operation is written once its slot is free. A write fills the
//            slot's eight words (the key with bytes at and above len zero, or zero) and ends
//            with done_o, which updates the slot's metadata. Order per slot: an operation on a
//            slot that has a set-aside operation stays at the head until that one is written,
//            as does a second load that must wait while the parked-load register is occupied.
//            The parked-load register is zeroed when its write ends; a FIFO entry is taken in
//            the last write of its words (the FIFO zeroes it after use). MASKED_KECCAK: every
//            word is written as two shares (key share 0 and share 1 of the operation, each XORed
//            with the same 64 fresh bits of a 512-bit PRNG value taken when the write starts);
//            a load starts only while the PRNG offers a fresh value (rnd_ok_i).
// Latency  : an operation on a free slot: pending one cycle after it is at the head, written in
//            the next eight cycles, taken in the last. Write order: parked load, waiting
//            zeroizes (lowest slot first), FIFO head; a set-aside operation is written from the
//            cycle its slot has no holder and no stream.
// Handshake: load_* valid/ready (ready in the last write of a head operation, for a dropped
//            entry or when the operation is set aside); the RAM write port is granted every
//            cycle wr_en_o is high.
module hce_key_load
  import hce_pkg::*;
#(
    parameter int unsigned NUM_KEYS = 16,
    parameter bit MASKED_KECCAK = 0,  // two shares per word, split with PRNG bits
    localparam int unsigned SlotW = $clog2(NUM_KEYS),
    localparam int unsigned RamAddrW = SlotW + 3
) (
    input  logic                            clk_i,           // eclk
    input  logic                            rst_ni,          // reset, active low
    input  logic                            en_i,            // RAM initialized
    // Key-load FIFO head
    input  logic                            load_valid_i,    // operation at the head
    output logic                            load_ready_o,    // operation taken
    input  hce_key_load_t                   load_i,          // the operation
    input  logic          [      KEY_W-1:0] load_key1_i,     // its key share 1 (MASKED_KECCAK)
    // Share split (MASKED_KECCAK; tied off otherwise)
    input  logic                            rnd_ok_i,        // a fresh PRNG value is offered
    input  logic          [      KEY_W-1:0] rnd_i,           // the value
    output logic                            rnd_take_o,      // a load write starts: take it
    // Slot state
    output logic          [   NUM_KEYS-1:0] pending_o,       // slot waits for its operation
    input  logic          [   NUM_KEYS-1:0] busy_i,          // slot has holders or a stream
    // RAM write port (highest priority)
    output logic                            wr_en_o,         // write in this cycle
    output logic          [   RamAddrW-1:0] wr_addr_o,       // word address
    output logic          [     WORD_W-1:0] wr_data_o,       // word (share 0)
    output logic          [     WORD_W-1:0] wr_data1_o,      // share 1 (MASKED_KECCAK, else 0)
    // End of the operation
    output logic                            done_o,          // metadata update
    output logic          [      SlotW-1:0] done_slot_o,     // its slot
    output logic                            done_zeroize_o,  // zeroize (else load)
    output logic          [KEY_BYTES_W-1:0] done_len_o,      // load: key bytes
    output logic          [            7:0] done_policy_o    // load: policy
);

  if (NUM_KEYS < 2 || NUM_KEYS > MAX_KEYS) begin : gen_err_keys
    $error("hce_key_load: NUM_KEYS must be 2..16");
  end

  typedef enum logic [1:0] {
    SRC_HEAD = 2'd0,  // the FIFO head
    SRC_PARK = 2'd1,  // the parked-load register
    SRC_ZERO = 2'd2   // a waiting zeroize
  } src_e;

  // Head stage
  logic                   head_in;  // head names an existing slot
  logic [      SlotW-1:0] head_slot;
  logic                   head_pend_q;  // the head's slot is pending (decoded a cycle ago)
  logic [      SlotW-1:0] head_slot_q;
  logic                   head_blocked;  // the head's slot has a set-aside operation
  logic                   drop;
  logic                   head_free;
  logic                   head_wr;
  logic                   set_zero;
  logic                   set_park;
  // Set-aside operations
  logic [   NUM_KEYS-1:0] zwait_q;
  logic                   park_valid_q;
  logic [      SlotW-1:0] park_slot_q;
  logic [KEY_BYTES_W-1:0] park_len_q;
  logic [            7:0] park_policy_q;
  logic [      KEY_W-1:0] park_key_q;
  logic [   NUM_KEYS-1:0] park_mask;
  logic [   NUM_KEYS-1:0] wait_mask;
  logic [   NUM_KEYS-1:0] zero_elig;
  logic [      SlotW-1:0] zero_slot;
  logic                   park_go;
  logic                   zero_go;
  logic                   head_go;
  // Write engine
  logic                   wr_q;
  src_e                   src_q;
  logic [      SlotW-1:0] wr_slot_q;
  logic [            2:0] widx_q;
  logic                   last_wr;

  assign head_in = (load_i.slot < KEY_ID_W'(NUM_KEYS));
  assign head_slot = load_i.slot[SlotW-1:0];
  assign park_mask = park_valid_q ? (NUM_KEYS'(1) << park_slot_q) : '0;
  assign wait_mask = zwait_q | park_mask;
  assign head_blocked = wait_mask[head_slot];
  assign drop = en_i && load_valid_i && !head_in;
  assign last_wr = wr_q && (widx_q == 3'd7);

  // The head's slot is pending from the cycle after the head was decoded; an ACQUIRE taken
  // before that cycle is a holder in busy_i by then, and none is granted afterwards, so a slot
  // that is pending and not busy stays free until its write.
  // A FETCH of a lane that holds no key may start a stream of the slot during the head's own
  // writes (it streams zeros); the head being written is never set aside.
  assign head_wr = wr_q && (src_q == SRC_HEAD);
  assign head_free = head_pend_q && !busy_i[head_slot_q];
  assign set_zero = head_pend_q && !head_wr && busy_i[head_slot_q] && load_i.zeroize;
  assign set_park  = head_pend_q && !head_wr && busy_i[head_slot_q] && !load_i.zeroize &&
      !park_valid_q;

  // Next write when the engine is idle: parked load, waiting zeroizes, head.
  always_comb begin
    zero_elig = zwait_q & ~park_mask & ~busy_i;
    zero_slot = '0;
    for (int s = NUM_KEYS - 1; s >= 0; s--) begin
      if (zero_elig[s]) begin
        zero_slot = SlotW'(s);
      end
    end
  end

  // A load's write starts only with a fresh PRNG value for its share split (MASKED_KECCAK);
  // a zeroize writes zeros and never waits for it.
  logic rnd_ok;

  assign rnd_ok  = MASKED_KECCAK ? rnd_ok_i : 1'b1;
  assign park_go = !wr_q && park_valid_q && !busy_i[park_slot_q] && rnd_ok;
  assign zero_go = !wr_q && !park_go && (zero_elig != '0);
  assign head_go = !wr_q && !park_go && !zero_go && head_free && (load_i.zeroize || rnd_ok);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_pend_q <= 1'b0;
      head_slot_q <= '0;
      zwait_q     <= '0;
      wr_q        <= 1'b0;
      src_q       <= SRC_HEAD;
      wr_slot_q   <= '0;
      widx_q      <= '0;
    end else begin
      // Head stage: decode, then write or set aside; the entry leaves with load_ready_o.
      if (load_ready_o) begin
        head_pend_q <= 1'b0;
      end else if (en_i && load_valid_i && head_in && !head_blocked && !head_pend_q) begin
        head_pend_q <= 1'b1;
        head_slot_q <= head_slot;
      end
      for (int unsigned s = 0; s < NUM_KEYS; s++) begin
        if (set_zero && (head_slot_q == SlotW'(s))) begin
          zwait_q[s] <= 1'b1;
        end else if (last_wr && (src_q == SRC_ZERO) && (wr_slot_q == SlotW'(s))) begin
          zwait_q[s] <= 1'b0;
        end
      end
      if (park_go || zero_go || head_go) begin
        wr_q      <= 1'b1;
        src_q     <= park_go ? SRC_PARK : (zero_go ? SRC_ZERO : SRC_HEAD);
        wr_slot_q <= park_go ? park_slot_q : (zero_go ? zero_slot : head_slot_q);
      end else if (last_wr) begin
        wr_q <= 1'b0;
      end
      if (!wr_q) begin
        widx_q <= '0;
      end else begin
        widx_q <= widx_q + 3'd1;
      end
    end
  end

  // Parked load: the key is held here only until its write ends, then zeroed.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_valid_q  <= 1'b0;
      park_slot_q   <= '0;
      park_len_q    <= '0;
      park_policy_q <= '0;
      park_key_q    <= '0;
    end else if (set_park || (last_wr && (src_q == SRC_PARK))) begin
      park_valid_q  <= set_park;
      park_slot_q   <= set_park ? head_slot_q : '0;
      park_len_q    <= set_park ? load_i.len : '0;
      park_policy_q <= set_park ? load_i.policy : '0;
      park_key_q    <= set_park ? load_i.key : '0;
    end
  end

  // A slot stays pending through its writes, so no ACQUIRE sees a half-written key.
  always_comb begin
    pending_o = wait_mask;
    if (head_pend_q) begin
      pending_o[head_slot_q] = 1'b1;
    end
    if (wr_q) begin
      pending_o[wr_slot_q] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Write words: key word widx with bytes at and above len masked, zero for a zeroize
  // ---------------------------------------------------------------------------------------------
  logic                   src_zeroize;
  logic [KEY_BYTES_W-1:0] src_len;
  logic [            7:0] src_policy;
  logic [     WORD_W-1:0] src_word;
  logic [     WORD_W-1:0] key_word;

  always_comb begin
    unique case (src_q)
      SRC_PARK: begin
        src_zeroize = 1'b0;
        src_len     = park_len_q;
        src_policy  = park_policy_q;
        src_word    = park_key_q[WORD_W*widx_q+:WORD_W];
      end
      SRC_ZERO: begin
        src_zeroize = 1'b1;
        src_len     = '0;
        src_policy  = '0;
        src_word    = '0;
      end
      default: begin
        src_zeroize = load_i.zeroize;
        src_len     = load_i.len;
        src_policy  = load_i.policy;
        src_word    = load_i.key[WORD_W*widx_q+:WORD_W];
      end
    endcase
  end

  logic [WORD_W-1:0] src_word1;  // share 1 of the word
  logic [WORD_W-1:0] mask_word;  // the fresh bits XORed into both shares
  logic [WORD_W-1:0] key_word1;
  logic [WORD_W-1:0] byte_keep;  // bytes below len of a load

  always_comb begin
    for (int unsigned b = 0; b < WORD_BYTES; b++) begin
      byte_keep[8*b+:8] = (src_zeroize || ({1'b0, widx_q, 3'(b)} >= src_len)) ? 8'h00 : 8'hFF;
    end
  end

  assign key_word  = (src_word ^ mask_word) & byte_keep;
  assign key_word1 = (src_word1 ^ mask_word) & byte_keep;

  // Share 1 and the share split exist only with MASKED_KECCAK: the parked load's share 1 and the
  // share-mask register (the PRNG value of the running load, zeroed in its last write edge).
  if (MASKED_KECCAK) begin : gen_shares
    logic [KEY_W-1:0] park_key1_q;
    logic [KEY_W-1:0] mask_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        park_key1_q <= '0;
      end else if (set_park || (last_wr && (src_q == SRC_PARK))) begin
        park_key1_q <= set_park ? load_key1_i : '0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mask_q <= '0;
      end else if (rnd_take_o || last_wr) begin
        mask_q <= rnd_take_o ? rnd_i : '0;
      end
    end

    assign rnd_take_o = park_go || (head_go && !load_i.zeroize);
    assign mask_word  = mask_q[WORD_W*widx_q+:WORD_W];
    always_comb begin
      unique case (src_q)
        SRC_PARK: src_word1 = park_key1_q[WORD_W*widx_q+:WORD_W];
        SRC_ZERO: src_word1 = '0;
        default:  src_word1 = load_key1_i[WORD_W*widx_q+:WORD_W];
      endcase
    end
  end else begin : gen_no_shares
    logic unused_shares;

    assign unused_shares = ^{load_key1_i, rnd_ok_i, rnd_i};
    assign rnd_take_o    = 1'b0;
    assign mask_word     = '0;
    assign src_word1     = '0;
  end

  assign wr_en_o        = wr_q;
  assign wr_addr_o      = {wr_slot_q, widx_q};
  assign wr_data_o      = key_word;
  assign wr_data1_o     = key_word1;

  assign load_ready_o   = (last_wr && (src_q == SRC_HEAD)) || drop || set_zero || set_park;
  assign done_o         = last_wr;
  assign done_slot_o    = wr_slot_q;
  assign done_zeroize_o = src_zeroize;
  assign done_len_o     = src_len;
  assign done_policy_o  = src_policy;

endmodule
