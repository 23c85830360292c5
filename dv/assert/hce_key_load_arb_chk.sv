// hce_key_load_arb_chk: checker of the key-load arbiter (concurrent SVA; the same properties
//            are proved by dv/formal/hce_key_load_arb_formal.sv).
// Function : sb_ready is the input register's empty flag (a flop); an accepted sideband
//            operation of an existing slot is in the input register in the next cycle, one of a
//            missing slot never enters it; the register is zero while empty; the FIFO is offered
//            an operation exactly when the register or the CSR source has one; a stalled FIFO
//            offer keeps valid and payload; one source per transfer; a taken operation is the
//            FIFO's word with the sideband policy bit telling its source, unless it was refused
//            (KEY_CSR_LOCK or a CSR load into a SIDEBAND_ONLY slot), which is taken and never
//            offered to the FIFO.
// Latency  : properties sampled at the rising edge of clk_i; disabled in reset.
// Handshake: observes only.
module hce_key_load_arb_chk
  import hce_pkg::*;
#(
    parameter int unsigned NUM_KEYS = 16
) (
    input logic          clk_i,           // aclk
    input logic          rst_ni,          // reset, active low
    input logic          sb_valid_i,      // sideband offer
    input logic          sb_ready_i,      // sideband taken
    input hce_key_load_t sb_i,            // sideband operation
    input logic          sb_reg_valid_i,  // input register full
    input hce_key_load_t sb_reg_i,        // input register
    input logic          sb_out_i,        // input register taken by the FIFO
    input logic          csr_valid_i,     // staging register offer
    input logic          csr_ready_i,     // staging register taken
    input hce_key_load_t csr_i,           // staging register operation
    input logic          refused_i,       // staging register operation refused
    input logic          fifo_valid_i,    // FIFO offer
    input logic          fifo_ready_i,    // FIFO taken
    input hce_key_load_t fifo_i           // FIFO word
);

  logic sb_load;

  assign sb_load = sb_valid_i && sb_ready_i && (sb_i.slot < KEY_ID_W'(NUM_KEYS));

  hce_hs_chk #(
      .WIDTH($bits(hce_key_load_t))
  ) u_fifo_hs_chk (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(fifo_valid_i),
      .ready_i(fifo_ready_i),
      .data_i (fifo_i)
  );

  a_ready_registered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sb_ready_i == !sb_reg_valid_i)
  else $error("hce_key_load_arb_chk: sideband ready is not the input register's empty flag");

  a_reg_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sb_load |=> sb_reg_valid_i && (sb_reg_i == $past(
      sb_i
  )))
  else $error("hce_key_load_arb_chk: accepted sideband operation not in the input register");

  a_reg_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sb_reg_valid_i |-> (sb_reg_i.slot < KEY_ID_W'(NUM_KEYS)))
  else $error("hce_key_load_arb_chk: operation of a missing slot in the input register");

  a_reg_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !sb_reg_valid_i |-> (sb_reg_i == '0))
  else $error("hce_key_load_arb_chk: key bits left in the empty input register");

  a_work_conserving :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fifo_valid_i == (sb_reg_valid_i || (csr_valid_i && !refused_i)))
  else $error("hce_key_load_arb_chk: FIFO offer does not match the sources' offers");

  a_one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(sb_out_i && csr_ready_i && !refused_i))
  else $error("hce_key_load_arb_chk: both sources taken in one cycle");

  // The FIFO word is the source's operation with the sideband bit of its policy replaced.
  logic sb_word_ok;
  logic csr_word_ok;

  assign sb_word_ok = (fifo_i.zeroize == sb_reg_i.zeroize) && (fifo_i.slot == sb_reg_i.slot) &&
      (fifo_i.len == sb_reg_i.len) && (fifo_i.policy == {sb_reg_i.policy[7:1], 1'b1}) &&
      (fifo_i.key == sb_reg_i.key);
  assign csr_word_ok = (fifo_i.zeroize == csr_i.zeroize) && (fifo_i.slot == csr_i.slot) &&
      (fifo_i.len == csr_i.len) && (fifo_i.policy == {csr_i.policy[7:1], 1'b0}) &&
      (fifo_i.key == csr_i.key);

  a_sb_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sb_out_i |-> sb_reg_valid_i && fifo_valid_i && fifo_ready_i && sb_word_ok)
  else $error("hce_key_load_arb_chk: sideband operation not the FIFO's word");

  a_csr_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      csr_ready_i && !refused_i |-> fifo_valid_i && fifo_ready_i && csr_word_ok)
  else $error("hce_key_load_arb_chk: CSR operation not the FIFO's word");

  a_refused_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) refused_i |-> csr_valid_i && csr_ready_i)
  else $error("hce_key_load_arb_chk: a refusal without a CSR operation taken");

endmodule
