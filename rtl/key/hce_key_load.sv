// hce_key_load: load and zeroize engine of the key store (eclk).
// Function : takes the operations of the key-load FIFO one at a time. An operation on a slot at
//            or above NUM_KEYS is taken and dropped. Otherwise the slot is pending from the
//            cycle after the operation reached the FIFO head (new ACQUIREs are refused, holders
//            are killed); once the slot has no holder and no FETCH stream reads it, the eight
//            words of the slot are written from the FIFO head (the key with bytes at and above
//            len zero, or zero for a zeroize) and the entry is taken with the last word, when
//            done_o updates the slot's metadata. The key is never copied into a register: the
//            words come straight from the FIFO entry, which stays at the head until then.
// Latency  : an operation on a free slot: pending one cycle after it is at the head, eight
//            write cycles, taken in the last of them; the next operation starts a cycle later.
// Handshake: load_* valid/ready (ready only in the last write cycle or for a dropped entry);
//            the RAM write port is granted every cycle wr_en_o is high.
module hce_key_load
  import hce_pkg::*;
#(
    parameter  int unsigned NUM_KEYS = 16,
    localparam int unsigned SlotW    = $clog2(NUM_KEYS),
    localparam int unsigned RamAddrW = SlotW + 3
) (
    input  logic                            clk_i,           // eclk
    input  logic                            rst_ni,          // reset, active low
    input  logic                            en_i,            // RAM initialized
    // Key-load FIFO head
    input  logic                            load_valid_i,    // operation at the head
    output logic                            load_ready_o,    // operation taken
    input  hce_key_load_t                   load_i,          // the operation
    // Slot state
    output logic          [   NUM_KEYS-1:0] pending_o,       // slot waits for its operation
    output logic          [      SlotW-1:0] op_slot_o,       // slot of the operation
    input  logic                            op_busy_i,       // slot has holders or a stream
    // RAM write port (highest priority)
    output logic                            wr_en_o,         // write in this cycle
    output logic          [   RamAddrW-1:0] wr_addr_o,       // word address
    output logic          [     WORD_W-1:0] wr_data_o,       // word
    // End of the operation
    output logic                            done_o,          // metadata update
    output logic                            done_zeroize_o,  // zeroize (else load)
    output logic          [KEY_BYTES_W-1:0] done_len_o,      // load: key bytes
    output logic          [            7:0] done_policy_o    // load: policy
);

  if (NUM_KEYS < 2 || NUM_KEYS > MAX_KEYS) begin : gen_err_keys
    $error("hce_key_load: NUM_KEYS must be 2..16");
  end

  typedef enum logic [1:0] {
    OP_IDLE  = 2'd0,  // no operation at the head, or it is being decoded
    OP_WAIT  = 2'd1,  // slot pending: waiting for holders and streams to drain
    OP_WRITE = 2'd2   // writing the slot's words
  } op_state_e;

  op_state_e             state_q;
  op_state_e             state_d;
  logic      [SlotW-1:0] slot_q;
  logic      [      2:0] widx_q;
  logic                  slot_in;
  logic                  drop;
  logic                  last_wr;

  assign slot_in = (load_i.slot < KEY_ID_W'(NUM_KEYS));
  assign drop    = (state_q == OP_IDLE) && en_i && load_valid_i && !slot_in;
  assign last_wr = (state_q == OP_WRITE) && (widx_q == 3'd7);

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      OP_IDLE:  if (en_i && load_valid_i && slot_in) state_d = OP_WAIT;
      OP_WAIT:  if (!op_busy_i) state_d = OP_WRITE;
      OP_WRITE: if (last_wr) state_d = OP_IDLE;
      default:  state_d = OP_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= OP_IDLE;
      slot_q  <= '0;
      widx_q  <= '0;
    end else begin
      state_q <= state_d;
      if ((state_q == OP_IDLE) && (state_d == OP_WAIT)) begin
        slot_q <= load_i.slot[SlotW-1:0];
      end
      if (state_q != OP_WRITE) begin
        widx_q <= '0;
      end else begin
        widx_q <= widx_q + 3'd1;
      end
    end
  end

  // The slot stays pending through the writes, so no ACQUIRE sees a half-written key.
  always_comb begin
    pending_o = '0;
    if (state_q != OP_IDLE) begin
      pending_o[slot_q] = 1'b1;
    end
  end

  assign op_slot_o = slot_q;

  // ---------------------------------------------------------------------------------------------
  // Write words: key word widx with bytes at and above len masked, zero for a zeroize
  // ---------------------------------------------------------------------------------------------
  logic [WORD_W-1:0] key_word;

  always_comb begin
    key_word = load_i.key[WORD_W*widx_q+:WORD_W];
    for (int unsigned b = 0; b < WORD_BYTES; b++) begin
      if (load_i.zeroize || ({1'b0, widx_q, 3'(b)} >= load_i.len)) begin
        key_word[8*b+:8] = 8'h00;
      end
    end
  end

  assign wr_en_o        = (state_q == OP_WRITE);
  assign wr_addr_o      = {slot_q, widx_q};
  assign wr_data_o      = key_word;

  assign load_ready_o   = last_wr || drop;
  assign done_o         = last_wr;
  assign done_zeroize_o = load_i.zeroize;
  assign done_len_o     = load_i.len;
  assign done_policy_o  = load_i.policy;

endmodule
