// hce_core_hreg: SHA-2 chaining value H0..H7, chaining adders, CORE_INIT start value.
// Function : H0..H3 and H4..H7 form two four-word rings on a serial load path. In each of the
//            four chaining steps after the last round, the a-side adder forms H3 + d and the
//            e-side adder H7 + h; the sums enter H0 and H4 (the rings rotate) and, through the
//            state bank, the working variables a and e (which shift as in a round). After four
//            steps H0..H7 and a..h both hold the new chaining value, so the next block starts
//            without a separate load. A half whose bit in chain_upd_i is low adds zero: that
//            lane keeps its H (lane not in the block, or aborted). CORE_INIT loads the initial
//            value, or with init_mid_i the midstate words mid_i (hce_core_mid), into the halves
//            in init_half_i (init_o gives the same value to a..h); restore writes one word
//            (both halves selectable); CORE_CLEAR zeroes the halves of H.
// Latency  : chain_a_o / chain_e_o combinational (one carry-propagate adder each); H
//            registered; init_o is a 2:1 select of the midstate and the IV.
// Handshake: none.
module hce_core_hreg
  import hce_pkg::*;
  import hce_core_pkg::*;
(
    input  logic                               clk_i,          // eclk
    // Chaining update
    input  logic                               chain_step_i,   // one serial step
    input  logic [ PAR_GROUPS-1:0]             chain_upd_i,    // halves that take the update
    input  logic                               chain_split_i,  // 32-bit lanes: split the carry
    input  logic [     WORD_W-1:0]             var_d_i,        // working variable d
    input  logic [     WORD_W-1:0]             var_h_i,        // working variable h
    output logic [     WORD_W-1:0]             chain_a_o,      // H3 + d, into H0 and a
    output logic [     WORD_W-1:0]             chain_e_o,      // H7 + h, into H4 and e
    // Initial value, restore and clear
    input  logic                               init_i,         // H <- IV in init_half_i halves
    input  logic                               init_mid_i,     // ... from mid_i instead
    input  logic [      LANES-1:0]             init_half_i,    // halves that load the IV
    input  logic [    H_WORDS-1:0][WORD_W-1:0] iv_i,           // initial hash value
    input  logic [    H_WORDS-1:0][WORD_W-1:0] mid_i,          // midstate words 0..7
    output logic [    H_WORDS-1:0][WORD_W-1:0] init_o,         // IV or midstate, for a..h
    input  logic                               st_wr_i,        // restore one word
    input  logic [STATE_IDX_W-1:0]             st_wr_idx_i,    // word index 0..7
    input  logic [      LANES-1:0]             st_wr_half_i,   // halves written
    input  logic [     WORD_W-1:0]             st_wr_data_i,   // restore data
    input  logic [      LANES-1:0]             clear_half_i,   // these halves of H <- 0
    // Chaining value
    output logic [    H_WORDS-1:0][WORD_W-1:0] h_o             // H0..H7
);

  localparam int unsigned RING = H_WORDS / 2;

  logic [H_WORDS-1:0][WORD_W-1:0] h_q;
  logic [H_WORDS-1:0][WORD_W-1:0] h_d;
  logic [H_WORDS-1:0][LANES-1:0] h_we;
  logic [WORD_W-1:0] upd_mask;

  // Start value of a CORE_INIT: the midstate of a chain or tree step, else the IV.
  assign init_o = init_mid_i ? mid_i : iv_i;

  // Per-half update mask: a kept half adds zero.
  always_comb begin
    for (int unsigned h = 0; h < PAR_GROUPS; h++) begin
      upd_mask[h*HALF_W+:HALF_W] = {HALF_W{chain_upd_i[h]}};
    end
  end

  assign chain_a_o = add_split(h_q[RING-1], var_d_i & upd_mask, chain_split_i);
  assign chain_e_o = add_split(h_q[H_WORDS-1], var_h_i & upd_mask, chain_split_i);

  // Next value: chaining step (rotate with the sums entering at H0 and H4), IV, restore, clear.
  always_comb begin
    for (int unsigned i = 0; i < H_WORDS; i++) begin
      h_d[i]  = h_q[i];
      h_we[i] = '0;
      if (init_i) begin
        for (int unsigned l = 0; l < LANES; l++) begin
          if (init_half_i[l]) begin
            h_d[i][l*HALF_W+:HALF_W] = init_o[i][l*HALF_W+:HALF_W];
          end
        end
        h_we[i] = init_half_i;
      end
      if (st_wr_i && (st_wr_idx_i == STATE_IDX_W'(i))) begin
        for (int unsigned l = 0; l < LANES; l++) begin
          if (st_wr_half_i[l]) begin
            h_d[i][l*HALF_W+:HALF_W] = st_wr_data_i[l*HALF_W+:HALF_W];
          end
        end
        h_we[i] = st_wr_half_i;
      end
      if (chain_step_i) begin
        if (i == 0) begin
          h_d[i] = chain_a_o;
        end else if (i == RING) begin
          h_d[i] = chain_e_o;
        end else begin
          h_d[i] = h_q[i-1];
        end
        h_we[i] = '1;
      end
      if (clear_half_i != '0) begin
        for (int unsigned l = 0; l < LANES; l++) begin
          if (clear_half_i[l]) begin
            h_d[i][l*HALF_W+:HALF_W] = '0;
          end
        end
        h_we[i] = clear_half_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < H_WORDS; i++) begin
      for (int unsigned l = 0; l < LANES; l++) begin
        if (h_we[i][l]) begin
          h_q[i][l*HALF_W+:HALF_W] <= h_d[i][l*HALF_W+:HALF_W];
        end
      end
    end
  end

  assign h_o = h_q;

endmodule
