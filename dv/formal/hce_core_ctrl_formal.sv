// hce_core_ctrl_formal: SymbiYosys wrapper of hce_core_ctrl's SHA-2 round control.
// Function : commands, aborts, digest ready and restore writes are free inputs (the command
//            held while offered and not taken); parity inputs are tied off (the parity report
//            is outside these properties); reset in the first cycle and at any later time.
//            Properties, the twins of hce_core_rctl_chk (bound in simulation): ROM address of
//            the cycle before a schedule step = mode base + ROUNDS x the step count; exactly
//            64 / ROUNDS or 80 / ROUNDS round cycles after the pre-add; the last followed by
//            exactly four chaining steps; no round with a chaining step or a Keccak round; the
//            mode holds while rounds run.
// Latency  : none (properties only).
// Handshake: none.
module hce_core_ctrl_formal
  import hce_pkg::*;
  import hce_core_pkg::*;
#(
    parameter int unsigned ROUNDS = 2
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      cmd_valid_i,
    input hce_core_cmd_t             cmd_i,
    input logic          [LANES-1:0] abort_i,
    input logic                      dig_ready_i,
    input logic                      st_wr_en_i,
    input logic          [      1:0] st_chk_i
);

  localparam int unsigned N256 = SHA256_ROUNDS / ROUNDS;
  localparam int unsigned N512 = SHA512_ROUNDS / ROUNDS;

  logic cmd_ready;
  logic busy;
  logic mode64;
  logic keccak;
  logic [ROM_ADDR_W-1:0] rom_addr;
  logic sha_load;
  logic sha_step;
  logic sha_round;
  logic chain_step;
  logic kec_round;
  logic init_q = 1'b1;
  logic [7:0] step_q;
  logic [2:0] chain_left_q;
  logic [ROM_ADDR_W-1:0] addr_q;
  logic past_valid_q;
  logic cont_q;
  logic last_q;
  logic round_q;
  logic mode64_q;
  logic [7:0] last_step;
  logic [ROM_ADDR_W-1:0] k_addr;
  logic last_round;

  hce_core_ctrl #(
      .ROUNDS(ROUNDS)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cmd_valid_i  (cmd_valid_i),
      .cmd_ready_o  (cmd_ready),
      .cmd_i        (cmd_i),
      .busy_o       (busy),
      .abort_i      (abort_i),
      .bb_taken_o   (),
      .dig_valid_o  (),
      .dig_ready_i  (dig_ready_i),
      .st_wr_en_i   (st_wr_en_i),
      .st_chk_i     (st_chk_i),
      .st_wr_sha_o  (),
      .st_wr_kec_o  (),
      .par_bad_i    ('0),
      .lane_we_i    ('0),
      .par_err_o    (),
      .par_grp_o    (),
      .par_lane_o   (),
      .par_multi_o  (),
      .mode64_o     (mode64),
      .keccak_o     (keccak),
      .rom_en_o     (),
      .rom_addr_o   (rom_addr),
      .iv_alg_o     (),
      .clear_o      (),
      .clear_mid_o  (),
      .init_sha_o   (),
      .init_kec_o   (),
      .init_mid_o   (),
      .init_half_o  (),
      .sha_load_o   (sha_load),
      .sha_step_o   (sha_step),
      .sha_round_o  (sha_round),
      .hkw_from_h_o (),
      .chain_step_o (chain_step),
      .chain_upd_o  (),
      .chain_split_o(),
      .kec_round_o  (kec_round),
      .absorb_mask_o(),
      .kec_go_i     (1'b1),
      .kec_adv_i    (1'b1)
  );

  assign last_step = mode64 ? 8'(N512) : 8'(N256);
  assign last_round = sha_round && (step_q == last_step);
  assign k_addr = (mode64 ? ROM_BASE_SHA512 : ROM_BASE_SHA256) + ROM_ADDR_W'(ROUNDS * 32'(step_q));

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
      chain_left_q <= '0;
      addr_q <= '0;
      past_valid_q <= 1'b0;
      cont_q <= 1'b0;
      last_q <= 1'b0;
      round_q <= 1'b0;
      mode64_q <= 1'b0;
    end else begin
      addr_q <= rom_addr;
      past_valid_q <= 1'b1;
      cont_q <= sha_step && !last_round;
      last_q <= last_round;
      round_q <= sha_round;
      mode64_q <= mode64;
      if (sha_load) begin
        step_q <= '0;
      end else if (sha_step && (step_q != 8'hff)) begin
        step_q <= step_q + 8'd1;
      end
      if (last_round) begin
        chain_left_q <= 3'(CHAIN_STEPS);
      end else if (chain_left_q != '0) begin
        chain_left_q <= chain_left_q - 3'd1;
      end
    end
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  // A command offered and not taken stays offered and unchanged (the cluster's rule).
  logic hold_q;
  hce_core_cmd_t cmd_q;
  always_ff @(posedge clk_i) begin
    hold_q <= rst_ni && cmd_valid_i && !cmd_ready;
    cmd_q  <= cmd_i;
  end
  always_comb begin
    if (hold_q && rst_ni) begin
      assume (cmd_valid_i && (cmd_i == cmd_q));
    end
  end

  always_comb begin
    if (rst_ni && !init_q) begin
      if (sha_step) begin
        assert (addr_q == k_addr);
      end
      if (sha_step && !sha_round) begin
        assert (step_q == '0);
      end
      if (sha_round) begin
        assert ((step_q != '0) && (step_q <= last_step));
        assert (!keccak);
      end
      assert (chain_step == (chain_left_q != '0));
      assert (!(sha_round && (chain_step || kec_round)));
      assert (!(sha_step && kec_round));
      if (past_valid_q) begin
        if (cont_q) begin
          assert (sha_round);
        end
        if (last_q) begin
          assert (!sha_round && chain_step);
        end
        if (round_q && sha_round) begin
          assert (mode64 == mode64_q);
        end
      end
    end
  end

endmodule
