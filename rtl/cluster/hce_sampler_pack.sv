// hce_sampler_pack: coefficient packer of the rejection sampler.
// Function : takes a compacted group of up to 16 kept candidates per cycle, formats each as a
//            2- or 4-byte little-endian coefficient (zero-extended, or sign-extended from 4 bits
//            for the eta maps), as one or two 16-bit slots, and appends the group's slots to a
//            SLOTS-entry slot register behind the slots it holds. Four slots leave per output
//            word (8 bytes; the job's last word holds the rest). An output burst of BURST_WORDS
//            words starts only when all its words are held (or all of the job's coefficients
//            are in), so a burst never waits for input and the output arbiter is never held
//            by a stalled sampler; burst_end marks its last word.
// Latency  : a group taken in cycle t is in the slot register at t+1; the first word of a
//            burst is offered from the slot register directly.
// Handshake: grp_ready_o = the group's slots fit behind the held slots (before this cycle's
//            output word leaves), a function of registers only; out valid/ready. flush_i
//            (kill, job start) empties the register and masks out_valid_o in its own cycle.
module hce_sampler_pack
  import hce_pkg::*;
#(
    parameter  int unsigned SLOTS       = 64,                          // 16-bit slots held
    parameter  int unsigned BURST_WORDS = 8,                           // output words per burst
    localparam int unsigned CANDS       = 16,
    localparam int unsigned CAND_W      = 24,
    localparam int unsigned CNT_W       = $clog2(CANDS + 1),
    localparam int unsigned COEF_W      = $clog2(SAMPLE_COEF_MAX + 1)
) (
    input  logic                                     clk_i,        // eclk
    input  logic                                     rst_ni,       // eclk reset, active low
    // Job
    input  logic                                     start_i,      // job start
    input  logic                                     flush_i,      // drop everything held
    input  logic          [JOB_ID_W-1:0]             job_id_i,     // job of the words
    input  logic          [  COEF_W-1:0]             coef_n_i,     // N
    input  logic                                     coef4_i,      // 4-byte coefficients
    input  logic                                     signed_i,     // eta map: 4-bit signed values
    // Compacted groups
    input  logic                                     grp_valid_i,  // group offered
    output logic                                     grp_ready_o,  // ... taken
    input  logic          [   CNT_W-1:0]             grp_cnt_i,    // kept candidates, 1..16
    input  logic          [   CANDS-1:0][CAND_W-1:0] grp_val_i,    // ... from index 0, zero above
    // Output words
    output logic                                     out_valid_o,  // DATA word offered
    input  logic                                     out_ready_i,  // ... taken
    output hce_out_word_t                            out_o,        // coefficients
    output logic                                     empty_o       // no slot held
);

  localparam int unsigned SLOT_W = 16;
  localparam int unsigned WORD_SLOTS = WORD_W / SLOT_W;  // 4
  localparam int unsigned GRP_SLOTS = 2 * CANDS;  // 32
  localparam int unsigned PTR_W = $clog2(SLOTS + 1);
  localparam int unsigned BCNT_W = $clog2(BURST_WORDS);
  localparam int unsigned BURST_SLOTS = BURST_WORDS * WORD_SLOTS;

  // A group that does not fit must leave at least a burst held (else neither side could move):
  // fill > SLOTS - GRP_SLOTS implies fill >= BURST_SLOTS.
  if (SLOTS < BURST_SLOTS + GRP_SLOTS - 1) begin : gen_err_slots
    $error("hce_sampler_pack: SLOTS must hold a burst beside a whole group less one slot");
  end
  if ((BURST_WORDS < 2) || (BURST_WORDS != (1 << BCNT_W)) || (BURST_WORDS > OUT_BURST_WORDS))
  begin : gen_err_burst_words
    $error("hce_sampler_pack: BURST_WORDS must be a power of two, 2..OUT_BURST_WORDS");
  end

  // Group slots: coefficient i in slot i (2 bytes) or slots 2i, 2i+1 (4 bytes), zero above.
  logic [GRP_SLOTS-1:0][SLOT_W-1:0] grp_slots;
  logic [    PTR_W-1:0]             grp_nslots;

  always_comb begin
    grp_slots = '0;
    for (int unsigned i = 0; i < CANDS; i++) begin
      logic [31:0] coef;
      coef = signed_i ? {{28{grp_val_i[i][3]}}, grp_val_i[i][3:0]} : 32'(grp_val_i[i]);
      if (coef4_i) begin
        grp_slots[2*i]   = coef[15:0];
        grp_slots[2*i+1] = coef[31:16];
      end else begin
        grp_slots[i] = coef[15:0];
      end
    end
    grp_nslots = coef4_i ? PTR_W'({grp_cnt_i, 1'b0}) : PTR_W'(grp_cnt_i);
  end

  // Slot register and its fill
  logic [       SLOTS-1:0][SLOT_W-1:0] slot_q;
  logic [       SLOTS-1:0][SLOT_W-1:0] slot_ins;
  logic [       SLOTS-1:0][SLOT_W-1:0] slot_d;
  logic [SLOTS*SLOT_W-1:0]             grp_shift;
  logic [       PTR_W-1:0]             fill_q;
  logic [       PTR_W-1:0]             fill_d;
  logic [      COEF_W-1:0]             in_cnt_q;  // coefficients taken into the register
  logic [      COEF_W-1:0]             in_cnt_d;
  logic                                all_in_q;  // all N coefficients taken
  logic                                burst_open_q;
  logic [      BCNT_W-1:0]             bcnt_q;
  logic                                grp_take;
  logic                                word_avail;
  logic                                start_ok;
  logic                                word_last;
  logic                                out_take;
  logic [             3:0]             word_nbytes;
  logic                                word_burst_end;
  logic [      WORD_W-1:0]             word_data;

  assign grp_ready_o = ((PTR_W + 1)'(fill_q) + (PTR_W + 1)'(grp_nslots)) <= (PTR_W + 1)'(SLOTS);
  assign grp_take = grp_valid_i && grp_ready_o && !flush_i;

  // Append behind the held slots: the group shifted up by the fill (a barrel shift in slot
  // steps), selected per slot above the fill, so nothing relies on cleared slots.
  assign grp_shift = (SLOTS * SLOT_W)'(grp_slots) << (SLOT_W * fill_q);
  always_comb begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      slot_ins[s] = (grp_take && (PTR_W'(s) >= fill_q)) ? grp_shift[SLOT_W*s+:SLOT_W] : slot_q[s];
    end
  end

  // Output word: a burst starts with all its words held, or once all coefficients are in.
  assign word_avail = (fill_q >= PTR_W'(WORD_SLOTS)) || (all_in_q && (fill_q != '0));
  assign start_ok = burst_open_q || (fill_q >= PTR_W'(BURST_SLOTS)) || all_in_q;
  assign out_valid_o = word_avail && start_ok && !flush_i;
  assign word_last = all_in_q && (fill_q <= PTR_W'(WORD_SLOTS));
  assign word_nbytes = word_last ? {fill_q[2:0], 1'b0} : 4'd8;
  assign word_burst_end = word_last || (bcnt_q == BCNT_W'(BURST_WORDS - 1));
  assign out_take = out_valid_o && out_ready_i;

  always_comb begin
    for (int unsigned b = 0; b < WORD_BYTES; b++) begin
      word_data[8*b+:8] = (4'(b) < word_nbytes) ? slot_q[b>>1][8*(b&1)+:8] : 8'h00;
    end
  end

  always_comb begin
    out_o           = '0;
    out_o.kind      = OUT_DATA;
    out_o.job_id    = job_id_i;
    out_o.data      = word_data;
    out_o.nbytes    = word_nbytes;
    out_o.burst_end = word_burst_end;
    out_o.status    = ST_OK;
  end

  // Next register: insert, then move down one word when a word leaves.
  always_comb begin
    slot_d = slot_ins;
    if (out_take) begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        slot_d[s] = '0;
        if (s + WORD_SLOTS < SLOTS) begin
          slot_d[s] = slot_ins[s+WORD_SLOTS];
        end
      end
    end
    fill_d = fill_q + (grp_take ? grp_nslots : '0);
    if (out_take) begin
      fill_d = fill_d - (word_last ? fill_q : PTR_W'(WORD_SLOTS));
    end
    in_cnt_d = in_cnt_q + (grp_take ? COEF_W'(grp_cnt_i) : '0);
  end

  always_ff @(posedge clk_i) begin
    if (grp_take || out_take) begin
      slot_q <= slot_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q       <= '0;
      in_cnt_q     <= '0;
      all_in_q     <= 1'b0;
      burst_open_q <= 1'b0;
      bcnt_q       <= '0;
    end else if (flush_i) begin
      fill_q       <= '0;
      burst_open_q <= 1'b0;
      bcnt_q       <= '0;
      if (start_i) begin
        in_cnt_q <= '0;
        all_in_q <= 1'b0;
      end
    end else begin
      fill_q   <= fill_d;
      in_cnt_q <= in_cnt_d;
      if (grp_take) begin
        all_in_q <= (in_cnt_d == coef_n_i);
      end
      if (out_take) begin
        burst_open_q <= !word_burst_end;
        bcnt_q       <= word_burst_end ? '0 : bcnt_q + BCNT_W'(1);
      end
    end
  end

  assign empty_o = (fill_q == '0);

endmodule
