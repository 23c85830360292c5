// hce_core_mid: midstate store of the unified core (SHA-2 M0..M7 and the Keccak midstate).
// Function : 25 x 64-bit words in 32-bit halves with one parity bit each (50 groups, as the
//            state bank). Words 0..7 hold a SHA-2 midstate (the two SHA-224/256 lanes in
//            their halves), words 0..24 a Keccak midstate. Written only by a restore write
//            with wr_i (parity from the written value; the write also records what the store
//            holds, from the core's mode) and zeroed by CORE_CLEAR of its halves. Checks every
//            stored half against its parity bit and reports per job lane: SHA-224/256 lane l
//            owns half l of words 0..7, a 64-bit SHA-2 store words 0..7 and a Keccak store all
//            25 words (both for lane 0). inj_i flips data bits (bit_b, and bit_b ^ 32 with dbl)
//            on the next restore write of word bit_a after arm rises; once per arm.
// Latency  : writes take effect at the next edge; words_o and par_o from flops; the check
//            report is registered (valid one cycle after a write); inj_fired_o one cycle
//            after the write that took the flip.
// Handshake: none; the core writes the store only while it is idle (restore port).
module hce_core_mid
  import hce_pkg::*;
  import hce_core_pkg::*;
(
    input  logic                                            clk_i,         // eclk
    input  logic                                            rst_ni,        // eclk reset, low
    // Restore write and clear
    input  logic                                            wr_i,          // write one word
    input  logic         [STATE_IDX_W-1:0]                  wr_idx_i,      // word 0..24
    input  logic         [      LANES-1:0]                  wr_half_i,     // halves written
    input  logic         [     WORD_W-1:0]                  wr_data_i,     // restore data
    input  logic                                            mode64_i,      // core mode: SHA-512
    input  logic                                            keccak_i,      // core mode: Keccak
    input  logic         [      LANES-1:0]                  clear_half_i,  // halves <- 0
    // Stored words and parity (CORE_INIT with mid)
    output logic         [STATE_WORDS-1:0][     WORD_W-1:0] words_o,       // midstate words
    output logic         [STATE_WORDS-1:0][ PAR_GROUPS-1:0] par_o,         // their parity bits
    // Parity check per job lane (registered levels)
    output logic         [      LANES-1:0]                  bad_o,         // a group in error
    output logic         [      LANES-1:0]                  multi_o,       // two or more groups
    output logic         [      LANES-1:0][ PAR_GROUPS-1:0] grp_o,         // halves in error
    output logic         [      LANES-1:0][STATE_IDX_W-1:0] word_o,        // lowest word in error
    // Error injection
    input  hce_ecc_inj_t                                    inj_i,         // word, bit, double
    output logic                                            inj_fired_o    // flip stored (pulse)
);

  typedef enum logic [1:0] {
    MK_SHA256 = 2'd0,  // halves of words 0..7, one per SHA-224/256 lane
    MK_SHA512 = 2'd1,  // words 0..7, lane 0
    MK_KECCAK = 2'd2   // words 0..24, lane 0
  } hce_mid_kind_e;

  if ((PAR_GROUPS != LANES) || (STATE_WORDS != BANK_ROWS * BANK_ROWS)) begin : gen_geom_err
    $error("hce_core_mid: one parity group per lane half and 25 words are assumed");
  end


  logic [STATE_WORDS-1:0][WORD_W-1:0] word_q;
  logic [STATE_WORDS-1:0][WORD_W-1:0] word_d;
  logic [STATE_WORDS-1:0][PAR_GROUPS-1:0] par_q;
  logic [STATE_WORDS-1:0][PAR_GROUPS-1:0] par_d;
  logic [STATE_WORDS-1:0][PAR_GROUPS-1:0] word_we;
  logic [STATE_WORDS-1:0] wr_hit;
  logic [WORD_W-1:0] inj_mask;
  logic inj_fire;
  logic inj_done_q;
  logic inj_fired_q;
  hce_mid_kind_e kind_q;
  logic [STATE_WORDS-1:0][PAR_GROUPS-1:0] bad_grp;
  logic [LANES-1:0][STATE_WORDS-1:0] job_bad;
  logic [LANES-1:0] job_multi;
  logic [LANES-1:0][PAR_GROUPS-1:0] job_grp;
  logic [LANES-1:0] bad_q;
  logic [LANES-1:0] multi_q;
  logic [LANES-1:0][PAR_GROUPS-1:0] grp_q;
  logic [LANES-1:0][STATE_IDX_W-1:0] word_q_lo;

  // ---------------------------------------------------------------------------------------------
  // Writes: restore word (parity of the value written, before any injected flip) or clear
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    inj_mask = '0;
    inj_mask[inj_i.bit_b[5:0]] = 1'b1;
    if (inj_i.dbl) begin
      inj_mask[inj_i.bit_b[5:0]^6'd32] = 1'b1;
    end
    for (int unsigned i = 0; i < STATE_WORDS; i++) begin
      wr_hit[i]  = wr_i && (wr_idx_i == STATE_IDX_W'(i));
      word_d[i]  = wr_data_i;
      word_we[i] = wr_hit[i] ? wr_half_i : '0;
      if (inj_i.arm && !inj_done_q && (inj_i.bit_a == 8'(i)) && wr_hit[i]) begin
        word_d[i] = wr_data_i ^ inj_mask;
      end
      for (int unsigned h = 0; h < PAR_GROUPS; h++) begin
        par_d[i][h] = ^wr_data_i[h*HALF_W+:HALF_W];
      end
      // A clear never meets a restore write (the core is idle for the restore port and a
      // CORE_CLEAR is a command); it wins all the same.
      if (clear_half_i != '0) begin
        word_d[i]  = '0;
        par_d[i]   = '0;
        word_we[i] = clear_half_i;
      end
    end
    inj_fire = inj_i.arm && !inj_done_q && wr_i && (clear_half_i == '0) &&
        (inj_i.bit_a < 8'(STATE_WORDS)) && (wr_idx_i == STATE_IDX_W'(inj_i.bit_a));
  end

  // Datapath registers: no reset, one enable per half.
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < STATE_WORDS; i++) begin
      for (int unsigned h = 0; h < PAR_GROUPS; h++) begin
        if (word_we[i][h]) begin
          word_q[i][h*HALF_W+:HALF_W] <= word_d[i][h*HALF_W+:HALF_W];
          par_q[i][h] <= par_d[i][h];
        end
      end
    end
  end

  // What the store holds: set by every midstate restore write from the core's mode (the
  // pass's CORE_INIT set it before the restore).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_q      <= MK_SHA256;
      inj_done_q  <= 1'b0;
      inj_fired_q <= 1'b0;
    end else begin
      if (wr_i) begin
        kind_q <= keccak_i ? MK_KECCAK : mode64_i ? MK_SHA512 : MK_SHA256;
      end
      inj_done_q  <= inj_i.arm && (inj_done_q || inj_fire);
      inj_fired_q <= inj_fire;
    end
  end

  assign inj_fired_o = inj_fired_q;
  assign words_o = word_q;
  assign par_o = par_q;

  // ---------------------------------------------------------------------------------------------
  // Parity check of every stored half, mapped to the job lanes of the stored kind
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned i = 0; i < STATE_WORDS; i++) begin
      for (int unsigned h = 0; h < PAR_GROUPS; h++) begin
        bad_grp[i][h] = ((^word_q[i][h*HALF_W+:HALF_W]) ^ par_q[i][h]) &&
            ((kind_q == MK_KECCAK) || (i < H_WORDS));
      end
    end
    job_bad   = '0;
    job_multi = '0;
    job_grp   = '0;
    if (kind_q == MK_SHA256) begin
      for (int unsigned l = 0; l < LANES; l++) begin
        for (int unsigned i = 0; i < STATE_WORDS; i++) begin
          job_bad[l][i] = bad_grp[i][l];
        end
        job_multi[l]  = two_or_more(job_bad[l]);
        job_grp[l][l] = |job_bad[l];
      end
    end else begin
      for (int unsigned i = 0; i < STATE_WORDS; i++) begin
        job_bad[0][i] = |bad_grp[i];
        job_multi[0]  = job_multi[0] || (&bad_grp[i]);
        job_grp[0]    = job_grp[0] | bad_grp[i];
      end
      job_multi[0] = job_multi[0] || two_or_more(job_bad[0]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bad_q     <= '0;
      multi_q   <= '0;
      grp_q     <= '0;
      word_q_lo <= '0;
    end else begin
      for (int unsigned l = 0; l < LANES; l++) begin
        bad_q[l]     <= |job_bad[l];
        multi_q[l]   <= job_multi[l];
        grp_q[l]     <= job_grp[l];
        word_q_lo[l] <= lowest_set(job_bad[l]);
      end
    end
  end

  assign bad_o   = bad_q;
  assign multi_o = multi_q;
  assign grp_o   = grp_q;
  assign word_o  = word_q_lo;

endmodule
