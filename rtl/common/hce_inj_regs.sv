// hce_inj_regs: the injection and scrub control registers (REG_INJECT, REG_INJECT_BITS,
//            REG_SCRUB_CTRL), one copy per clock domain (CSR block in aclk, engine registers
//            in eclk); both copies see every write, so they hold the same values.
// Function : REG_INJECT [3:0] RAM id (ids at or above NUM_IDS select no target), [4] dbl,
//            [5] arm, [9:8] core; REG_INJECT_BITS [7:0] bit_a, [15:8] bit_b; REG_SCRUB_CTRL
//            [0] enable, [31:16] interval (reset 0x0100). Byte strobes apply. The arm clears
//            when arm_clr_i reports that the selected target applied the flip; a write of
//            REG_INJECT in the same cycle wins. The core field is bits 9:8 of inject_rd_o.
//            While allow_i is low (life-cycle enable low or INJ_LOCK set) REG_INJECT and
//            REG_INJECT_BITS read zero, writes of them are ignored and reported on refused_o,
//            arm_o is low and their fields return to the reset values (an armed injection is
//            dropped); REG_SCRUB_CTRL is not affected. SILENT (recompute option): REG_INJECT
//            [6] silent is kept (a state-bank target then flips data and parity together);
//            without it bit 6 reads 0 and silent_o is 0. SHARE1 (masked Keccak option):
//            REG_INJECT [7] share1 is kept (the target's share 1: key shares, share bank);
//            without it bit 7 reads 0 and share1_o is 0.
// Latency  : a write is visible on the outputs in the next cycle; allow_i low drops arm_o and
//            the read values in the same cycle, the fields at the next edge.
// Handshake: wr_*_i are one-cycle write strobes with wdata_i / wmask_i; outputs are levels.
module hce_inj_regs
  import hce_pkg::*;
#(
    parameter  int unsigned NUM_IDS  = NUM_RAM_IDS,
    parameter  bit          SILENT   = 0,                   // REG_INJECT[6] silent state-bank fault
    parameter  bit          SHARE1   = 0,                   // REG_INJECT[7] share 1 (MASKED_KECCAK)
    localparam int unsigned RAM_ID_W = $bits(hce_ram_id_e)
) (
    input  logic                           clk_i,        // register clock
    input  logic                           rst_ni,       // reset, active low
    input  logic                           wr_inject_i,  // write of REG_INJECT
    input  logic                           wr_bits_i,    // write of REG_INJECT_BITS
    input  logic                           wr_scrub_i,   // write of REG_SCRUB_CTRL
    input  logic            [        31:0] wdata_i,      // write data
    input  logic            [        31:0] wmask_i,      // byte strobes as a bit mask
    input  logic                           arm_clr_i,    // selected target applied the flip
    input  logic                           allow_i,      // injection allowed (else locked)
    output logic                           refused_o,    // an injection write was ignored
    output logic            [        31:0] inject_rd_o,  // REG_INJECT read value
    output logic            [        31:0] bits_rd_o,    // REG_INJECT_BITS read value
    output logic            [        31:0] scrub_rd_o,   // REG_SCRUB_CTRL read value
    output logic            [RAM_ID_W-1:0] ram_o,        // selected RAM id
    output logic                           arm_o,        // armed, RAM id below NUM_IDS
    output logic                           dbl_o,        // two bits
    output logic                           silent_o,     // silent fault (SILENT)
    output logic                           share1_o,     // share 1 is the target (SHARE1)
    output logic            [         7:0] bit_a_o,      // code bit (state bank: lane)
    output logic            [         7:0] bit_b_o,      // second code bit (data bit)
    output hce_scrub_ctrl_t                scrub_o       // scrub enable and interval
);

  if (NUM_IDS < 1 || NUM_IDS > (1 << RAM_ID_W)) begin : gen_err_ids
    $error("hce_inj_regs: NUM_IDS must be 1 to 2**RAM_ID_W");
  end

  logic [ RAM_ID_W-1:0] ram_q;
  logic                 dbl_q;
  logic                 silent_q;
  logic                 share1_q;
  logic                 share1_new;
  logic                 arm_q;
  logic                 arm_d;
  logic [CORE_ID_W-1:0] core_q;
  logic [          7:0] bit_a_q;
  logic [          7:0] bit_b_q;
  logic                 scrub_en_q;
  logic [         15:0] scrub_interval_q;
  logic [ RAM_ID_W-1:0] ram_new;
  logic                 dbl_new;
  logic                 silent_new;
  logic                 arm_new;
  logic [CORE_ID_W-1:0] core_new;
  logic [         15:0] bits_new;
  logic                 scrub_en_new;
  logic [         15:0] scrub_interval_new;

  assign inject_rd_o = allow_i ?
      {22'b0, 2'(core_q), share1_q, silent_q, arm_q, dbl_q, 4'(ram_q)} : '0;
  assign bits_rd_o = allow_i ? {16'b0, bit_b_q, bit_a_q} : '0;
  assign refused_o = !allow_i && (wr_inject_i || wr_bits_i);
  assign scrub_rd_o = {scrub_interval_q, 15'b0, scrub_en_q};

  // Each field takes the written bits under the byte strobes and keeps the others.
  assign ram_new = (ram_q & ~wmask_i[RAM_ID_W-1:0]) |
      (wdata_i[RAM_ID_W-1:0] & wmask_i[RAM_ID_W-1:0]);
  assign dbl_new = wmask_i[4] ? wdata_i[4] : dbl_q;
  assign silent_new = SILENT && (wmask_i[6] ? wdata_i[6] : silent_q);
  assign share1_new = SHARE1 && (wmask_i[7] ? wdata_i[7] : share1_q);
  assign arm_new = wmask_i[5] ? wdata_i[5] : arm_q;
  assign core_new = (core_q & ~wmask_i[8+:CORE_ID_W]) | (wdata_i[8+:CORE_ID_W] &
      wmask_i[8+:CORE_ID_W]);
  assign bits_new = ({bit_b_q, bit_a_q} & ~wmask_i[15:0]) | (wdata_i[15:0] & wmask_i[15:0]);
  assign scrub_en_new = wmask_i[0] ? wdata_i[0] : scrub_en_q;
  assign scrub_interval_new = (scrub_interval_q & ~wmask_i[31:16]) |
      (wdata_i[31:16] & wmask_i[31:16]);

  always_comb begin
    arm_d = arm_q;
    if (arm_clr_i) begin
      arm_d = 1'b0;
    end
    if (wr_inject_i) begin
      arm_d = arm_new;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_q            <= '0;
      dbl_q            <= 1'b0;
      silent_q         <= 1'b0;
      share1_q         <= 1'b0;
      arm_q            <= 1'b0;
      core_q           <= '0;
      bit_a_q          <= '0;
      bit_b_q          <= '0;
      scrub_en_q       <= 1'b0;
      scrub_interval_q <= 16'h0100;
    end else begin
      if (!allow_i) begin
        // Locked: the injection fields return to their reset values, writes are ignored.
        ram_q    <= '0;
        dbl_q    <= 1'b0;
        silent_q <= 1'b0;
        share1_q <= 1'b0;
        arm_q    <= 1'b0;
        core_q  <= '0;
        bit_a_q <= '0;
        bit_b_q <= '0;
      end else begin
        arm_q <= arm_d;
        if (wr_inject_i) begin
          ram_q    <= ram_new;
          dbl_q    <= dbl_new;
          silent_q <= silent_new;
          share1_q <= share1_new;
          core_q   <= core_new;
        end
        if (wr_bits_i) begin
          bit_a_q <= bits_new[7:0];
          bit_b_q <= bits_new[15:8];
        end
      end
      if (wr_scrub_i) begin
        scrub_en_q       <= scrub_en_new;
        scrub_interval_q <= scrub_interval_new;
      end
    end
  end

  assign arm_o = allow_i && arm_q && (32'(ram_q) < NUM_IDS);
  assign ram_o = ram_q;
  assign dbl_o = dbl_q;
  assign silent_o = silent_q;
  assign share1_o = share1_q;
  assign bit_a_o = bit_a_q;
  assign bit_b_o = bit_b_q;

  always_comb begin
    scrub_o          = '0;
    scrub_o.enable   = scrub_en_q;
    scrub_o.interval = scrub_interval_q;
  end

endmodule
