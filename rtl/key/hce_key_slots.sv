// hce_key_slots: slot metadata, holders and the ACQUIRE check of the key store (eclk).
// Function : per slot valid, len, policy and an 8-bit generation in flops; one holder register
//            (valid, slot) per core and lane. ACQUIRE checks valid (ST_KEY_EMPTY), pending
//            (ST_KEY_ZEROIZED) and the policy (ST_KEY_POLICY; with MASKED_KECCAK also MASKED_ONLY:
//            a slot with it refuses a job that is not masked) in that order and with ST_OK
//            makes the lane a holder; RELEASE clears the lane's holder. A lane that holds a
//            pending slot sees key_kill_o. A finished load or zeroize (op_done_i) and an
//            uncorrectable key word (ecc_inval_i) update the slot and bump its generation.
// Latency  : the answer to an ACQUIRE taken in cycle t is on rsp_* in cycle t + 1; holder and
//            metadata updates are visible in the cycle after their cause.
// Handshake: req_take_i marks the one request taken in this cycle; responses have no ready.
module hce_key_slots
  import hce_pkg::*;
#(
    parameter int unsigned NUM_KEYS = 16,
    parameter int unsigned NUM_CORES = 4,
    parameter bit MASKED_KECCAK = 0,  // the MASKED_ONLY policy bit is checked
    localparam int unsigned SlotW = $clog2(NUM_KEYS),
    localparam int unsigned PortW = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1
) (
    input  logic                                      clk_i,         // eclk
    input  logic                                      rst_ni,        // reset, active low
    // The request taken in this cycle
    input  logic                                      req_take_i,    // a request is taken
    input  logic         [      PortW-1:0]            req_port_i,    // its cluster
    input  hce_key_req_t                              req_i,         // the request
    // ACQUIRE answers
    output logic         [  NUM_CORES-1:0]            rsp_valid_o,   // answer per cluster
    output hce_key_rsp_t [  NUM_CORES-1:0]            rsp_o,         // answer
    // FETCH check of the request on req_i
    output logic                                      fetch_ok_o,    // lane holds the slot
    output logic         [KEY_BYTES_W-1:0]            fetch_len_o,   // key bytes of the slot
    // Load and zeroize engine
    input  logic         [   NUM_KEYS-1:0]            pending_i,     // slot pending
    output logic         [   NUM_KEYS-1:0]            slot_held_o,   // slot has a holder
    input  logic                                      op_done_i,     // operation finished
    input  logic         [      SlotW-1:0]            op_slot_i,     // its slot
    input  logic                                      op_zeroize_i,  // it was a zeroize
    input  logic         [KEY_BYTES_W-1:0]            op_len_i,      // load: key bytes
    input  logic         [            7:0]            op_policy_i,   // load: policy
    // Uncorrectable key word read for a FETCH
    input  logic                                      ecc_inval_i,   // invalidate the slot
    input  logic         [      SlotW-1:0]            ecc_slot_i,    // its slot
    // Slot state
    output logic         [   NUM_KEYS-1:0]            slot_valid_o,  // slot holds a key
    output logic         [  NUM_CORES-1:0][LANES-1:0] key_kill_o     // holder of a pending slot
);

  localparam int unsigned NumHolders = NUM_CORES * LANES;
  localparam int unsigned HoldIdxW = $clog2(NumHolders);
  localparam logic [KEY_BYTES_W-1:0] MaxLen = KEY_BYTES_W'(KEY_W / 8);

  if (NUM_KEYS < 2 || NUM_KEYS > MAX_KEYS) begin : gen_err_keys
    $error("hce_key_slots: NUM_KEYS must be 2..16");
  end
  if (NUM_CORES < 1 || NUM_CORES > MAX_CORES) begin : gen_err_cores
    $error("hce_key_slots: NUM_CORES must be 1..4");
  end

  logic            [  NUM_KEYS-1:0]                  valid_q;
  logic            [  NUM_KEYS-1:0][KEY_BYTES_W-1:0] len_q;
  logic            [  NUM_KEYS-1:0][            7:0] policy_q;
  logic            [  NUM_KEYS-1:0][            7:0] gen_q;
  logic            [NumHolders-1:0]                  hold_q;
  logic            [NumHolders-1:0][      SlotW-1:0] hold_slot_q;

  // ---------------------------------------------------------------------------------------------
  // Decode of the request taken in this cycle
  // ---------------------------------------------------------------------------------------------
  logic                                              slot_in;  // the request's slot exists
  logic            [     SlotW-1:0]                  sidx;
  logic            [  HoldIdxW-1:0]                  hidx;
  logic                                              s_valid;
  logic                                              s_pending;
  hce_key_policy_t                                   s_policy;
  logic                                              policy_ok;
  hce_status_e                                       acq_status;
  logic                                              acq_take;
  logic                                              rel_take;

  assign slot_in   = (req_i.slot < KEY_ID_W'(NUM_KEYS));
  assign sidx      = req_i.slot[SlotW-1:0];
  assign hidx      = HoldIdxW'(LANES * req_port_i + req_i.lane);
  assign s_valid   = slot_in && valid_q[sidx];
  assign s_pending = slot_in && pending_i[sidx];
  assign s_policy  = hce_key_policy_t'(policy_q[sidx]);

  // Policy table: HMAC by SHA-2 family, KMAC by strength; every other operation is refused.
  always_comb begin
    policy_ok = 1'b0;
    unique case (req_i.jop)
      OP_HMAC: begin
        if (alg_is_sha256_family(req_i.alg)) begin
          policy_ok = s_policy.hmac_sha256;
        end else if (!alg_is_keccak(req_i.alg) && alg_valid(req_i.alg)) begin
          policy_ok = s_policy.hmac_sha512;
        end
      end
      OP_KMAC: begin
        if (req_i.alg == ALG_CSHAKE128) begin
          policy_ok = s_policy.kmac128;
        end else if (req_i.alg == ALG_CSHAKE256) begin
          policy_ok = s_policy.kmac256;
        end
      end
      default: policy_ok = 1'b0;
    endcase
    if (MASKED_KECCAK && s_policy.masked_only && !req_i.masked) begin
      policy_ok = 1'b0;
    end
  end

  always_comb begin
    if (!s_valid) begin
      acq_status = ST_KEY_EMPTY;
    end else if (s_pending) begin
      acq_status = ST_KEY_ZEROIZED;
    end else if (!policy_ok) begin
      acq_status = ST_KEY_POLICY;
    end else begin
      acq_status = ST_OK;
    end
  end

  assign acq_take = req_take_i && (req_i.op == KEY_REQ_ACQUIRE);
  assign rel_take = req_take_i && (req_i.op == KEY_REQ_RELEASE);

  // A FETCH streams the key only to a lane that holds the slot while it is valid and not
  // pending; any other FETCH gets beats of zero.
  assign fetch_ok_o = hold_q[hidx] && (hold_slot_q[hidx] == sidx) && s_valid && !s_pending;
  assign fetch_len_o = slot_in ? len_q[sidx] : '0;

  // ---------------------------------------------------------------------------------------------
  // ACQUIRE answer register: one request is taken per cycle in all, so one register serves
  // every cluster.
  // ---------------------------------------------------------------------------------------------
  logic                     rsp_valid_q;
  logic         [PortW-1:0] rsp_port_q;
  hce_key_rsp_t             rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= acq_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (acq_take) begin
      rsp_port_q   <= req_port_i;
      rsp_q.lane   <= req_i.lane;
      rsp_q.status <= acq_status;
      rsp_q.len    <= (acq_status == ST_OK) ? len_q[sidx] : '0;
      rsp_q.gen    <= (acq_status == ST_OK) ? gen_q[sidx] : '0;
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      rsp_valid_o[c] = rsp_valid_q && (rsp_port_q == PortW'(c));
      rsp_o[c]       = rsp_q;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Holders
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q      <= '0;
      hold_slot_q <= '0;
    end else begin
      if (acq_take && (acq_status == ST_OK)) begin
        hold_q[hidx]      <= 1'b1;
        hold_slot_q[hidx] <= sidx;
      end else if (rel_take) begin
        hold_q[hidx] <= 1'b0;
      end
    end
  end

  always_comb begin
    slot_held_o = '0;
    for (int unsigned h = 0; h < NumHolders; h++) begin
      if (hold_q[h]) begin
        slot_held_o[hold_slot_q[h]] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      for (int unsigned l = 0; l < LANES; l++) begin
        key_kill_o[c][l] = hold_q[LANES*c+l] && pending_i[hold_slot_q[LANES*c+l]];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Slot metadata. The operation engine writes a slot only when no FETCH stream of it is
  // active, and an uncorrectable word is only reported by such a stream, so the two updates
  // never name one slot in one cycle; the operation's update is applied last.
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      len_q    <= '0;
      policy_q <= '0;
      gen_q    <= '0;
    end else begin
      if (ecc_inval_i) begin
        valid_q[ecc_slot_i] <= 1'b0;
        gen_q[ecc_slot_i]   <= gen_q[ecc_slot_i] + 8'd1;
      end
      if (op_done_i) begin
        valid_q[op_slot_i]  <= !op_zeroize_i;
        len_q[op_slot_i]    <= op_zeroize_i ? '0 : ((op_len_i > MaxLen) ? MaxLen : op_len_i);
        policy_q[op_slot_i] <= op_zeroize_i ? '0 : op_policy_i;
        gen_q[op_slot_i]    <= gen_q[op_slot_i] + 8'd1;
      end
    end
  end

  assign slot_valid_o = valid_q;

endmodule
