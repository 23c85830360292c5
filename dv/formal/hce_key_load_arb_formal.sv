// hce_key_load_arb_formal: SymbiYosys wrapper of hce_key_load_arb (immediate assertions only).
// Function : both sources are free inputs that keep a stalled offer (valid and payload held
//            until ready); the FIFO's ready is free; reset in the first cycle and at any time.
//            Properties (also in hce_key_load_arb_chk, bound in simulation): sb_ready is the
//            input register's empty flag; an accepted sideband operation of an existing slot is
//            in the register in the next cycle, one of a missing slot never enters it; the
//            register is zero while empty; the FIFO is offered an operation exactly when the
//            register or the CSR source has one (work conserving); a stalled FIFO offer keeps
//            valid and payload; one source per transfer; the payload is the granted source's
//            with the sideband policy bit telling the source; a source that holds its offer
//            waits for at most one transfer of the other source; with the lock input free, a
//            refused CSR operation is taken without a transfer, every CSR operation offered
//            while locked and not yet holding a grant is refused, and no CSR load reaches the
//            FIFO for a slot whose SIDEBAND_ONLY flag is set.
// Latency  : none (properties only).
// Handshake: none.
module hce_key_load_arb_formal
  import hce_pkg::*;
#(
    parameter int unsigned NUM_KEYS = 16
) (
    input logic          clk_i,
    input logic          rst_ni,
    input logic          sb_valid_i,
    input hce_key_load_t sb_i,
    input logic          csr_valid_i,
    input hce_key_load_t csr_i,
    input logic          csr_lock_i,
    input logic          fifo_ready_i
);

  logic          sb_ready;
  logic          csr_ready;
  logic          fifo_valid;
  logic          refused;
  hce_key_load_t fifo;
  logic          init_q = 1'b1;

  hce_key_load_arb #(
      .NUM_KEYS(NUM_KEYS)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .sb_valid_i  (sb_valid_i),
      .sb_ready_o  (sb_ready),
      .sb_i        (sb_i),
      .csr_valid_i (csr_valid_i),
      .csr_ready_o (csr_ready),
      .csr_i       (csr_i),
      .csr_lock_i  (csr_lock_i),
      .refused_o   (refused),
      .fifo_valid_o(fifo_valid),
      .fifo_ready_i(fifo_ready_i),
      .fifo_o      (fifo)
  );

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // Previous cycle (valid only after a cycle out of reset).
  logic          prev_q;
  logic          sb_stall_q;
  logic          csr_stall_q;
  logic          fifo_stall_q;
  hce_key_load_t sb_q;
  hce_key_load_t csr_q;
  hce_key_load_t fifo_q;

  always_ff @(posedge clk_i) begin
    prev_q       <= rst_ni && !init_q;
    sb_stall_q   <= sb_valid_i && !sb_ready;
    csr_stall_q  <= csr_valid_i && !csr_ready;
    fifo_stall_q <= fifo_valid && !fifo_ready_i;
    sb_q         <= sb_i;
    csr_q        <= csr_i;
    fifo_q       <= fifo;
  end

  // Sources keep a stalled offer.
  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
    if (rst_ni && prev_q && sb_stall_q) begin
      assume (sb_valid_i && (sb_i == sb_q));
    end
    if (rst_ni && prev_q && csr_stall_q) begin
      assume (csr_valid_i && (csr_i == csr_q));
    end
  end

  logic                sb_load;
  logic                sb_out;
  hce_key_load_t       sb_tagged;
  hce_key_load_t       csr_tagged;
  logic                load_q;
  logic          [1:0] wait_sb_q;  // CSR transfers while the register's offer waits
  logic          [1:0] wait_csr_q;  // sideband transfers while the CSR offer waits

  assign sb_load = sb_valid_i && sb_ready && (sb_i.slot < KEY_ID_W'(NUM_KEYS));
  assign sb_out  = u_dut.sb_out;

  always_comb begin
    sb_tagged            = u_dut.sb_reg_q;
    sb_tagged.policy[0]  = 1'b1;
    csr_tagged           = csr_i;
    csr_tagged.policy[0] = 1'b0;
  end

  always_ff @(posedge clk_i) begin
    load_q <= sb_load;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_sb_q  <= '0;
      wait_csr_q <= '0;
    end else begin
      if (!u_dut.sb_reg_valid_q || sb_out) begin
        wait_sb_q <= '0;
      end else if (csr_ready && !refused) begin
        wait_sb_q <= wait_sb_q + 2'd1;
      end
      if (!csr_valid_i || csr_ready) begin
        wait_csr_q <= '0;
      end else if (sb_out) begin
        wait_csr_q <= wait_csr_q + 2'd1;
      end
    end
  end

  always_comb begin
    if (rst_ni && !init_q) begin
      assert (sb_ready == !u_dut.sb_reg_valid_q);
      assert (!u_dut.sb_reg_valid_q || (u_dut.sb_reg_q.slot < KEY_ID_W'(NUM_KEYS)));
      assert (u_dut.sb_reg_valid_q || (u_dut.sb_reg_q == '0));
      assert (fifo_valid == (u_dut.sb_reg_valid_q || (csr_valid_i && !refused)));
      assert (!(sb_out && csr_ready && !refused));
      assert (!sb_out || (fifo_valid && fifo_ready_i && (fifo == sb_tagged)));
      assert (!csr_ready || refused || (fifo_valid && fifo_ready_i && (fifo == csr_tagged)));
      assert (!fifo_valid || (fifo == sb_tagged) || (fifo == csr_tagged));
      assert (!refused || (csr_valid_i && csr_ready));
      assert (!(csr_valid_i && csr_lock_i && !u_dut.hold_gnt_q[1]) || refused);
      assert (!(csr_ready && !refused && !csr_i.zeroize && u_dut.sbo_q[csr_i.slot[$clog2(
          NUM_KEYS
      )-1:0]]));
      // A held CSR offer was not refused when first offered, and only its own transfer can
      // change the flags while it holds the grant.
      assert (!(u_dut.hold_gnt_q[1] && csr_valid_i && !csr_i.zeroize &&
                u_dut.sbo_q[csr_i.slot[$clog2(
          NUM_KEYS
      )-1:0]]));
      assert (wait_sb_q <= 2'd1);
      assert (wait_csr_q <= 2'd1);
      // Inductive strengthening: a held grant is one-hot and belongs to the source that was
      // stalled; a waiting source has the arbiter's priority after one transfer of the other.
      assert ((u_dut.hold_gnt_q & (u_dut.hold_gnt_q - 2'd1)) == '0);
      assert (!u_dut.hold_gnt_q[0] || u_dut.sb_reg_valid_q);
      assert (!prev_q || !u_dut.hold_gnt_q[1] || csr_stall_q);
      assert ((wait_csr_q == '0) || ((u_dut.u_rr.prio_mask_q == 2'b10) && !u_dut.hold_gnt_q[0]));
      assert ((wait_sb_q == '0) || ((u_dut.u_rr.prio_mask_q == 2'b00) && !u_dut.hold_gnt_q[1]));
    end
    if (rst_ni && prev_q && load_q) begin
      assert (u_dut.sb_reg_valid_q && (u_dut.sb_reg_q == sb_q));
    end
    if (rst_ni && prev_q && fifo_stall_q) begin
      assert (fifo_valid && (fifo == fifo_q));
    end
  end

endmodule
