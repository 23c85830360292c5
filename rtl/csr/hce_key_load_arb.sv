// hce_key_load_arb: key-load arbiter in front of the key-load FIFO (aclk).
// Function : the sideband key port enters through a one-entry input register; round robin
//            between that register (source 0) and the CSR block's staging register (source 1),
//            so neither starves the other and each source's operations keep their order. The
//            policy's sideband bit is set for a sideband operation and cleared for a CSR one. A
//            sideband offer naming a slot at or above NUM_KEYS is taken and dropped before the
//            register (the CSR block refuses such a slot before it stages it). A stalled offer
//            keeps its grant, so the FIFO input is stable until taken. The input register is
//            zeroed in the edge that hands its operation to the FIFO: no key byte stays in it.
//            A CSR operation offered while csr_lock_i, or a CSR load into a slot whose
//            SIDEBAND_ONLY flag is set, is taken and dropped with a refused_o pulse; the flags
//            (set by a load with policy bit 1, cleared by a sideband load without it, kept by a
//            zeroize) change as the FIFO takes a load. MASKED_KECCAK: the sideband operation's
//            key share 1 is held beside it in the input register (zeroed alike) and offered with
//            it; a CSR operation offers share 1 zero (the key store splits it).
// Latency  : a sideband operation taken in cycle t is offered to the FIFO in t + 1; sb_ready_o
//            is high again in the cycle after the FIFO took it (one operation per two cycles);
//            combinational from the CSR source to the FIFO input; a drop or refusal in its cycle.
// Handshake: valid/ready on every port. sb_ready_o is a flop (the input register is empty), so
//            no combinational path runs from sb_valid_i or sb_i to it; csr_ready_o is the
//            CSR grant with the FIFO's ready.
module hce_key_load_arb
  import hce_pkg::*;
#(
    parameter int unsigned NUM_KEYS      = 16,
    parameter bit          MASKED_KECCAK = 0    // sideband key share 1
) (
    input  logic                      clk_i,         // aclk
    input  logic                      rst_ni,        // reset, active low
    // Sideband key port
    input  logic                      sb_valid_i,    // operation offered
    output logic                      sb_ready_o,    // taken
    input  hce_key_load_t             sb_i,          // operation
    input  logic          [KEY_W-1:0] sb_key1_i,     // its key share 1 (MASKED_KECCAK)
    // CSR staging register
    input  logic                      csr_valid_i,   // operation offered
    output logic                      csr_ready_o,   // taken
    input  hce_key_load_t             csr_i,         // operation
    // Locks
    input  logic                      csr_lock_i,    // KEY_CSR_LOCK: every CSR operation is refused
    output logic                      refused_o,     // a CSR operation was refused (pulse)
    // Key-load FIFO
    output logic                      fifo_valid_o,  // operation offered
    input  logic                      fifo_ready_i,  // taken
    output hce_key_load_t             fifo_o,        // operation
    output logic          [KEY_W-1:0] fifo_key1_o    // its key share 1 (MASKED_KECCAK, else 0)
);

  if (NUM_KEYS < 2 || NUM_KEYS > MAX_KEYS) begin : gen_err_keys
    $error("hce_key_load_arb: NUM_KEYS must be 2..16");
  end

  localparam int unsigned SrcSb = 0;
  localparam int unsigned SlotW = $clog2(NUM_KEYS);
  localparam int unsigned SrcCsr = 1;

  logic                         sb_reg_valid_q;
  hce_key_load_t                sb_reg_q;
  logic                         sb_take;
  logic                         sb_drop;
  logic                         sb_load;
  logic          [         1:0] req;
  logic          [         1:0] rr_req;
  logic          [         1:0] gnt;
  logic                         gnt_idx;
  logic          [         1:0] hold_gnt_q;
  logic                         xfer;
  logic                         sb_out;
  hce_key_load_t                sel;
  logic          [NUM_KEYS-1:0] sbo_q;  // SIDEBAND_ONLY per slot
  logic                         csr_refuse;
  logic                         csr_req;

  // ---------------------------------------------------------------------------------------------
  // Sideband input register
  // ---------------------------------------------------------------------------------------------
  assign sb_ready_o = !sb_reg_valid_q;
  assign sb_take    = sb_valid_i && !sb_reg_valid_q;
  assign sb_drop    = sb_i.slot >= KEY_ID_W'(NUM_KEYS);
  assign sb_load    = sb_take && !sb_drop;
  assign sb_out     = gnt[SrcSb] && fifo_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sb_reg_valid_q <= 1'b0;
      sb_reg_q       <= '0;
    end else begin
      if (sb_load || sb_out) begin
        sb_reg_valid_q <= sb_load;
        sb_reg_q       <= sb_load ? sb_i : '0;
      end
    end
  end

  if (MASKED_KECCAK) begin : gen_share1
    logic [KEY_W-1:0] sb_reg1_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sb_reg1_q <= '0;
      end else if (sb_load || sb_out) begin
        sb_reg1_q <= (sb_load && !sb_i.zeroize) ? sb_key1_i : '0;
      end
    end

    assign fifo_key1_o = gnt_idx ? '0 : sb_reg1_q;
  end else begin : gen_no_share1
    logic unused_key1;

    assign unused_key1 = ^sb_key1_i;
    assign fifo_key1_o = '0;
  end

  // ---------------------------------------------------------------------------------------------
  // Arbiter
  // ---------------------------------------------------------------------------------------------
  // A refused CSR operation never requests: it is taken at once. The CSR block stages only
  // slots below NUM_KEYS, so csr_i.slot indexes sbo_q.
  // An offer that already holds its grant (the FIFO stalled it) is not refused afterwards, so
  // the FIFO input stays stable until taken.
  assign csr_refuse = csr_valid_i && !hold_gnt_q[SrcCsr] &&
      (csr_lock_i || (!csr_i.zeroize && sbo_q[csr_i.slot[SlotW-1:0]]));
  assign csr_req = csr_valid_i && !csr_refuse;
  assign refused_o = csr_refuse;

  assign req = {csr_req, sb_reg_valid_q};

  // While an offer is stalled only its source requests, so the grant and the FIFO input hold.
  assign rr_req = (|hold_gnt_q) ? (req & hold_gnt_q) : req;

  hce_rr_arb #(
      .N(2)
  ) u_rr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (rr_req),
      .accept_i (xfer),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx)
  );

  assign xfer = (|gnt) && fifo_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_gnt_q <= '0;
    end else begin
      hold_gnt_q <= ((|gnt) && !fifo_ready_i) ? gnt : '0;
    end
  end

  always_comb begin
    sel           = gnt_idx ? csr_i : sb_reg_q;
    sel.policy[0] = !gnt_idx;  // hce_key_policy_t.sideband
  end

  assign fifo_valid_o = |gnt;
  assign fifo_o       = sel;
  assign csr_ready_o  = (gnt[SrcCsr] && fifo_ready_i) || csr_refuse;

  // SIDEBAND_ONLY flags, updated as the FIFO takes a load.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sbo_q <= '0;
    end else if (xfer && !sel.zeroize) begin
      if (sel.policy[1]) begin  // hce_key_policy_t.sideband_only
        sbo_q[sel.slot[SlotW-1:0]] <= 1'b1;
      end else if (!gnt_idx) begin
        sbo_q[sel.slot[SlotW-1:0]] <= 1'b0;
      end
    end
  end

endmodule
