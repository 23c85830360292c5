// hce_core_rctl_chk: SHA-2 round control of the core controller (1 or 2 rounds per cycle).
// Function : a model counts the schedule-step cycles since the block's window load (0 in the
//            pre-add) and the chaining steps after the last round. Properties (also proved
//            by dv/formal/hce_core_ctrl.sby): the ROM address of the cycle before a step is
//            the mode base plus ROUNDS x the step count (K of the hkw formed); a block runs
//            exactly 64 / ROUNDS (SHA-224/256) or 80 / ROUNDS (SHA-512 family) round cycles
//            after its pre-add; the last one is followed by exactly four chaining steps; a
//            round never coincides with a chaining step or a Keccak round; the mode holds
//            while the rounds run.
// Latency  : none.
// Handshake: observes only.
module hce_core_rctl_chk
  import hce_pkg::*;
  import hce_core_pkg::*;
#(
    parameter int unsigned ROUNDS = 1  // SHA-2 rounds per cycle
) (
    input logic                  clk_i,         // eclk
    input logic                  rst_ni,        // eclk reset, active low
    input logic                  sha_load_i,    // window load (start cycle)
    input logic                  sha_step_i,    // pre-add or round cycle
    input logic                  sha_round_i,   // round cycle
    input logic                  chain_step_i,  // chaining step
    input logic                  kec_round_i,   // Keccak round
    input logic                  mode64_i,      // 64-bit SHA-2
    input logic                  keccak_i,      // Keccak mode
    input logic [ROM_ADDR_W-1:0] rom_addr_i     // constant ROM address
);

  localparam int unsigned N256 = SHA256_ROUNDS / ROUNDS;
  localparam int unsigned N512 = SHA512_ROUNDS / ROUNDS;

  logic [7:0] step_q;
  logic [2:0] chain_left_q;
  logic [ROM_ADDR_W-1:0] addr_q;
  logic [7:0] last_step;
  logic [ROM_ADDR_W-1:0] k_addr;
  logic last_round;

  assign last_step = mode64_i ? 8'(N512) : 8'(N256);
  assign last_round = sha_round_i && (step_q == last_step);
  assign k_addr = (mode64_i ? ROM_BASE_SHA512 : ROM_BASE_SHA256) +
      ROM_ADDR_W'(ROUNDS * 32'(step_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
      chain_left_q <= '0;
      addr_q <= '0;
    end else begin
      addr_q <= rom_addr_i;
      if (sha_load_i) begin
        step_q <= '0;
      end else if (sha_step_i && (step_q != 8'hff)) begin
        step_q <= step_q + 8'd1;
      end
      if (last_round) begin
        chain_left_q <= 3'(CHAIN_STEPS);
      end else if (chain_left_q != '0) begin
        chain_left_q <= chain_left_q - 3'd1;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) sha_step_i |-> (addr_q == k_addr))
  else $error("hce_core_rctl_chk: constant ROM address is not mode base + ROUNDS x round");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (sha_step_i && !sha_round_i) |-> (step_q == '0))
  else $error("hce_core_rctl_chk: pre-add outside the cycle after the window load");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sha_round_i |-> ((step_q != '0) && (step_q <= last_step)))
  else $error("hce_core_rctl_chk: more round cycles than the mode has");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (sha_step_i && !last_round) |=> sha_round_i)
  else $error("hce_core_rctl_chk: round sequence ended before the last round");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      last_round |=> (!sha_round_i && chain_step_i))
  else $error("hce_core_rctl_chk: the last round is not followed by the chaining update");
  assert property (@(posedge clk_i) disable iff (!rst_ni) chain_step_i == (chain_left_q != '0))
  else $error("hce_core_rctl_chk: chaining steps are not the four after the last round");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(sha_round_i && (chain_step_i || kec_round_i)) && !(sha_step_i && kec_round_i))
  else $error("hce_core_rctl_chk: a round overlaps a chaining step or a Keccak round");
  assert property (@(posedge clk_i) disable iff (!rst_ni) sha_round_i |-> ($stable(
      mode64_i
  ) && !keccak_i))
  else $error("hce_core_rctl_chk: the mode changed while the rounds run");

endmodule
