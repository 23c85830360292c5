// hce_sampler: rejection sampler of one core cluster (SAMPLE jobs), between squeeze and output.
// Function : takes the job's XOF stream as 64-bit squeeze words, cuts it into candidates of g
//            bits least significant bit first (g = 12 and 24 carry up to 16 bits of a word into
//            the next), masks each to w bits, keeps it when below q, applies the value map
//            (none, or the FIPS 204 half-byte maps of eta 2 and 4 by a 16-entry constant table),
//            compacts the kept candidates of a word and stops counting at N. hce_sampler_pack
//            packs them into 2- or 4-byte little-endian coefficients and OUT_DATA words.
//            full_o rises once N candidates are kept (the controller then stops squeezing);
//            words after that, and every word after a kill, are taken and dropped.
// Latency  : input word to the packer three cycles (input register, compare row register,
//            compaction register); the packer's words leave from its slot register.
// Handshake: start_i loads the job (params, id) and end_i ends it (STATUS word loaded); in and
//            out are valid/ready. in_ready_o is a function of the sampler's own registers
//            only: high whenever the packer has room for the word ahead of it, and always
//            while full_o or after a kill. kill_i (the lane's kill, a level from the kill
//            cycle to the next job) flushes every stage and masks out_valid_o at once.
module hce_sampler
  import hce_pkg::*;
(
    input  logic                              clk_i,        // eclk
    input  logic                              rst_ni,       // eclk reset, active low
    // Job
    input  logic                              start_i,      // SAMPLE job accepted
    input  logic               [JOB_ID_W-1:0] job_id_i,     // ... its job id
    input  hce_sample_params_t                params_i,     // ... its parameters
    input  logic                              end_i,        // job's STATUS word loaded
    input  logic                              kill_i,       // lane killed: flush, drop
    output logic                              active_o,     // squeeze words come here
    output logic                              full_o,       // N kept: stop squeezing
    output logic                              idle_o,       // nothing held or due out
    // Squeeze words
    input  logic                              in_valid_i,   // squeeze word offered
    output logic                              in_ready_o,   // ... taken
    input  logic               [  WORD_W-1:0] in_data_i,    // 8 XOF bytes, byte 0 in 7:0
    // Output words
    output logic                              out_valid_o,  // DATA word offered
    input  logic                              out_ready_i,  // ... taken
    output hce_out_word_t                     out_o         // coefficients, little-endian
);

  localparam int unsigned CANDS = 16;  // candidates of one word at most (g = 4)
  localparam int unsigned CAND_W = 24;  // widest group
  localparam int unsigned CNT_W = $clog2(CANDS + 1);  // 0..16
  localparam int unsigned COEF_W = $clog2(SAMPLE_COEF_MAX + 1);  // 0..1024
  localparam int unsigned EXT_W = 16 + WORD_W + CAND_W;  // carry, word, read-past padding

  // Candidate cut of one word: the group size and, for g = 12 and 24, the word's position in
  // the three-word period of the stream (192 bits = 16 or 8 candidates).
  typedef enum logic [3:0] {
    CUT_G4    = 4'd0,
    CUT_G8    = 4'd1,
    CUT_G16   = 4'd2,
    CUT_G12_0 = 4'd3,  // no carry in, 5 candidates, 4 bits out
    CUT_G12_1 = 4'd4,  // 4 bits in, 5 candidates, 8 bits out
    CUT_G12_2 = 4'd5,  // 8 bits in, 6 candidates, none out
    CUT_G24_0 = 4'd6,  // no carry in, 2 candidates, 16 bits out
    CUT_G24_1 = 4'd7,  // 16 bits in, 3 candidates, 8 bits out
    CUT_G24_2 = 4'd8   // 8 bits in, 3 candidates, none out
  } hce_smp_cut_e;

  typedef enum logic [2:0] {
    GRP_4  = 3'd0,
    GRP_8  = 3'd1,
    GRP_12 = 3'd2,
    GRP_16 = 3'd3,
    GRP_24 = 3'd4
  } hce_smp_grp_e;

  // Bit of the candidate stream where candidate 0 of the cut starts, in {carry16, word}: the
  // carry is the previous word's bits 63:48, so c carried bits start at 16 - c.
  function automatic int unsigned cut_base(hce_smp_cut_e cut);
    case (cut)
      CUT_G12_1: return 12;
      CUT_G12_2: return 8;
      CUT_G24_1: return 0;
      CUT_G24_2: return 8;
      default:   return 16;
    endcase
  endfunction

  function automatic int unsigned cut_step(hce_smp_cut_e cut);
    case (cut)
      CUT_G4:                          return 4;
      CUT_G8:                          return 8;
      CUT_G16:                         return 16;
      CUT_G12_0, CUT_G12_1, CUT_G12_2: return 12;
      default:                         return 24;
    endcase
  endfunction

  function automatic logic [CNT_W-1:0] cut_count(hce_smp_cut_e cut);
    case (cut)
      CUT_G4:    return CNT_W'(16);
      CUT_G8:    return CNT_W'(8);
      CUT_G16:   return CNT_W'(4);
      CUT_G12_2: return CNT_W'(6);
      CUT_G24_0: return CNT_W'(2);
      CUT_G24_1: return CNT_W'(3);
      CUT_G24_2: return CNT_W'(3);
      default:   return CNT_W'(5);
    endcase
  endfunction

  // FIPS 204 CoeffFromHalfByte as tables (kept z only): eta 2: 2 - (z mod 5), z < 15;
  // eta 4: 4 - z, z < 9. Four-bit two's complement; the packer sign-extends it.
  function automatic logic [3:0] eta_map(hce_sample_map_e map, logic [3:0] z);
    logic [3:0] v;
    v = 4'h0;
    if (map == SAMPLE_MAP_ETA4) begin
      v = 4'd4 - z;
    end else begin
      case (z)
        4'd0, 4'd5, 4'd10: v = 4'h2;
        4'd1, 4'd6, 4'd11: v = 4'h1;
        4'd2, 4'd7, 4'd12: v = 4'h0;
        4'd3, 4'd8, 4'd13: v = 4'hF;
        4'd4, 4'd9, 4'd14: v = 4'hE;
        default:           v = 4'h0;
      endcase
    end
    return v;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Job registers (loaded at start)
  // ---------------------------------------------------------------------------------------------
  logic                           active_q;
  logic                           killed_q;
  logic            [JOB_ID_W-1:0] job_id_q;
  hce_smp_grp_e                   grp_q;
  logic            [  CAND_W-1:0] mask_q;  // 2^w - 1 (and the group's own bits)
  logic            [    CAND_W:0] q_q;  // modulus, 1..2^24
  logic            [  COEF_W-1:0] coef_n_q;
  logic                           coef4_q;  // 4-byte coefficients
  hce_sample_map_e                map_q;
  hce_smp_grp_e                   grp_d;
  logic            [  CAND_W-1:0] mask_d;
  logic            [         4:0] w_clip;

  always_comb begin
    case (params_i.group_bits)
      8'd8:    grp_d = GRP_8;
      8'd12:   grp_d = GRP_12;
      8'd16:   grp_d = GRP_16;
      8'd24:   grp_d = GRP_24;
      default: grp_d = GRP_4;
    endcase
    w_clip = (params_i.width_bits > 8'd24) ? 5'd24 : params_i.width_bits[4:0];
    // Variable left shift of a constant at job start (validated w); also clipped to g.
    mask_d = CAND_W'((25'd1 << w_clip) - 25'd1);
    case (grp_d)
      GRP_4:   mask_d = mask_d & 24'h00000F;
      GRP_8:   mask_d = mask_d & 24'h0000FF;
      GRP_12:  mask_d = mask_d & 24'h000FFF;
      GRP_16:  mask_d = mask_d & 24'h00FFFF;
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      killed_q <= 1'b0;
    end else begin
      if (start_i) begin
        active_q <= 1'b1;
        killed_q <= 1'b0;
      end else begin
        if (end_i) begin
          active_q <= 1'b0;
        end
        if (kill_i && active_q) begin
          killed_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      job_id_q <= job_id_i;
      grp_q    <= grp_d;
      mask_q   <= mask_d;
      q_q      <= params_i.modulus[CAND_W:0];
      coef_n_q <= params_i.coef_count[COEF_W-1:0];
      coef4_q  <= (params_i.coef_fmt[2:0] == 3'd4);
      map_q    <= hce_sample_map_e'(params_i.coef_fmt[5:4]);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Pipeline handshake: stage 1 (input word), stage 2 (compare row), stage 3 (compacted group,
  // offered to the packer). Words are dropped at the input once N are kept or after a kill.
  // ---------------------------------------------------------------------------------------------
  logic s1_valid_q;
  logic s2_valid_q;
  logic s3_valid_q;
  logic s3_ready;  // packer takes the group
  logic s2_adv;
  logic s1_adv;
  logic in_take;
  logic discard;
  logic full_q;
  logic flush;

  assign flush    = kill_i || killed_q || start_i;
  assign discard  = full_q || killed_q || kill_i || !active_q;
  assign s2_adv   = !s3_valid_q || s3_ready;
  assign s1_adv   = !s2_valid_q || s2_adv;
  assign in_ready_o = discard || !s1_valid_q || s1_adv;
  assign in_take  = in_valid_i && in_ready_o && !discard;

  // ---------------------------------------------------------------------------------------------
  // Stage 1: input word, the carry of the previous word and the word's cut
  // ---------------------------------------------------------------------------------------------
  logic         [WORD_W-1:0] s1_word_q;
  logic         [      15:0] s1_carry_q;
  hce_smp_cut_e              s1_cut_q;
  logic         [      15:0] carry_q;  // bits 63:48 of the previous word of the job
  logic         [       1:0] phase_q;  // word position in the three-word period (g = 12, 24)
  hce_smp_cut_e              cut_now;

  always_comb begin
    case (grp_q)
      GRP_8:   cut_now = CUT_G8;
      GRP_16:  cut_now = CUT_G16;
      GRP_12:  cut_now = (phase_q == 2'd0) ? CUT_G12_0 : (phase_q == 2'd1) ? CUT_G12_1 : CUT_G12_2;
      GRP_24:  cut_now = (phase_q == 2'd0) ? CUT_G24_0 : (phase_q == 2'd1) ? CUT_G24_1 : CUT_G24_2;
      default: cut_now = CUT_G4;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      phase_q    <= '0;
    end else begin
      if (flush) begin
        s1_valid_q <= 1'b0;
      end else if (in_take) begin
        s1_valid_q <= 1'b1;
      end else if (s1_adv) begin
        s1_valid_q <= 1'b0;
      end
      if (start_i) begin
        phase_q <= '0;
      end else if (in_take) begin
        phase_q <= (phase_q == 2'd2) ? 2'd0 : phase_q + 2'd1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_take) begin
      s1_word_q  <= in_data_i;
      s1_carry_q <= carry_q;
      s1_cut_q   <= cut_now;
      carry_q    <= in_data_i[WORD_W-1-:16];
    end
  end

  // Candidates: fixed bit selects per cut (a 9-way select per candidate), then the mask and
  // one row of 16 parallel compares against q.
  logic [EXT_W-1:0]             s1_ext;
  logic [CANDS-1:0][CAND_W-1:0] cand;
  logic [CANDS-1:0]             cand_keep;
  logic [CANDS-1:0][CAND_W-1:0] cand_val;
  logic [CNT_W-1:0]             cand_cnt;

  assign s1_ext   = {{CAND_W{1'b0}}, s1_word_q, s1_carry_q};
  assign cand_cnt = cut_count(s1_cut_q);

  always_comb begin
    for (int unsigned k = 0; k < CANDS; k++) begin
      cand[k] = '0;
      for (int unsigned c = 0; c <= 8; c++) begin
        if (s1_cut_q == hce_smp_cut_e'(c)) begin
          cand[k] = s1_ext[cut_base(hce_smp_cut_e'(c))+k*cut_step(hce_smp_cut_e'(c))+:CAND_W];
        end
      end
      cand[k] = cand[k] & mask_q;
      cand_keep[k] = (CNT_W'(k) < cand_cnt) && ({1'b0, cand[k]} < q_q);
      cand_val[k] = (map_q == SAMPLE_MAP_NONE) ?
          cand[k] : {{(CAND_W - 4) {1'b0}}, eta_map(map_q, cand[k][3:0])};
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 2: compare row register; truncation at N and compaction
  // ---------------------------------------------------------------------------------------------
  logic [ CANDS-1:0]             s2_keep_q;
  logic [ CANDS-1:0][CAND_W-1:0] s2_val_q;
  logic [COEF_W-1:0]             rem_q;  // coefficients still to keep

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else if (flush) begin
      s2_valid_q <= 1'b0;
    end else if (s1_adv) begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_adv && s1_valid_q) begin
      s2_keep_q <= cand_keep;
      s2_val_q  <= cand_val;
    end
  end

  // Exclusive prefix counts of the kept flags: kept before candidate k (truncation at the
  // remaining count) and rejected before k (the compaction shift of candidate k).
  logic [CANDS-1:0][CNT_W-1:0] kept_before;
  logic [CANDS-1:0][CNT_W-1:0] shift_amt;
  logic [CANDS-1:0]            keep_t;
  logic [CNT_W-1:0]            keep_cnt;

  // Two levels: counts of the four 4-candidate groups and their prefix, then the prefix
  // inside a group (at most three flags), so no count ripples through all 16 flags.
  logic [      3:0][      2:0] quad_cnt;
  logic [      3:0][CNT_W-1:0] quad_pre;

  always_comb begin
    for (int unsigned g = 0; g < 4; g++) begin
      quad_cnt[g] = 3'(s2_keep_q[4*g]) + 3'(s2_keep_q[4*g+1]) + 3'(s2_keep_q[4*g+2]) +
          3'(s2_keep_q[4*g+3]);
    end
    quad_pre[0] = '0;
    quad_pre[1] = CNT_W'(quad_cnt[0]);
    quad_pre[2] = CNT_W'(quad_cnt[0]) + CNT_W'(quad_cnt[1]);
    quad_pre[3] = CNT_W'(quad_cnt[0]) + CNT_W'(quad_cnt[1]) + CNT_W'(quad_cnt[2]);
    for (int unsigned k = 0; k < CANDS; k++) begin
      kept_before[k] = quad_pre[k>>2];
      for (int unsigned i = k & ~32'd3; i < k; i++) begin
        kept_before[k] = kept_before[k] + CNT_W'(s2_keep_q[i]);
      end
    end
  end

  // Kept of the word: all its kept candidates, or the remaining count when fewer.
  logic [CNT_W-1:0] word_cnt;
  assign word_cnt = quad_pre[3] + CNT_W'(quad_cnt[3]);
  assign keep_cnt = (COEF_W'(word_cnt) > rem_q) ? CNT_W'(rem_q) : word_cnt;

  always_comb begin
    for (int unsigned k = 0; k < CANDS; k++) begin
      shift_amt[k] = CNT_W'(k) - kept_before[k];
      keep_t[k] = s2_keep_q[k] && (COEF_W'(kept_before[k]) < rem_q);
    end
  end

  // Compaction network: four levels; at level j a kept candidate moves down by 2^j when bit j
  // of its shift is set. Taking the bits least significant first, no two kept candidates ever
  // meet in one position (the shifts of two kept candidates differ by less than their
  // distance), so each position is a two-way select.
  typedef struct packed {
    logic              vld;
    logic [CNT_W-1:0]  sh;
    logic [CAND_W-1:0] val;
  } hce_smp_elem_t;

  hce_smp_elem_t [4:0][CANDS-1:0] net;
  logic [CANDS-1:0][CAND_W-1:0] cmp_val;

  always_comb begin
    for (int unsigned k = 0; k < CANDS; k++) begin
      net[0][k].vld = keep_t[k];
      net[0][k].sh  = shift_amt[k];
      net[0][k].val = s2_val_q[k];
    end
    for (int unsigned j = 0; j < 4; j++) begin
      for (int unsigned k = 0; k < CANDS; k++) begin
        net[j+1][k] = '0;
        if (net[j][k].vld && !net[j][k].sh[j]) begin
          net[j+1][k] = net[j][k];
        end
        if (k + (1 << j) < CANDS) begin
          if (net[j][k+(1<<j)].vld && net[j][k+(1<<j)].sh[j]) begin
            net[j+1][k] = net[j][k+(1<<j)];
          end
        end
      end
    end
    for (int unsigned k = 0; k < CANDS; k++) begin
      cmp_val[k] = net[4][k].val;
    end
  end

  // Kept count: full_o once N are kept; the words behind are then dropped.
  logic [COEF_W-1:0] rem_d;
  assign rem_d = rem_q - COEF_W'(keep_cnt);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rem_q  <= '0;
      full_q <= 1'b0;
    end else if (start_i) begin
      rem_q  <= params_i.coef_count[COEF_W-1:0];
      full_q <= 1'b0;
    end else if (s2_valid_q && s2_adv && !flush) begin
      rem_q  <= rem_d;
      full_q <= (rem_d == '0);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 3: compacted group (only groups with a kept candidate), offered to the packer
  // ---------------------------------------------------------------------------------------------
  logic [CNT_W-1:0]             s3_cnt_q;
  logic [CANDS-1:0][CAND_W-1:0] s3_val_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else if (flush) begin
      s3_valid_q <= 1'b0;
    end else if (s2_adv) begin
      s3_valid_q <= s2_valid_q && (keep_cnt != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_adv && s2_valid_q) begin
      s3_cnt_q <= keep_cnt;
      s3_val_q <= cmp_val;
    end
  end

  logic idle_pack;

  hce_sampler_pack u_pack (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (start_i),
      .flush_i    (flush),
      .job_id_i   (job_id_q),
      .coef_n_i   (coef_n_q),
      .coef4_i    (coef4_q),
      .signed_i   (map_q != SAMPLE_MAP_NONE),
      .grp_valid_i(s3_valid_q),
      .grp_ready_o(s3_ready),
      .grp_cnt_i  (s3_cnt_q),
      .grp_val_i  (s3_val_q),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_o      (out_o),
      .empty_o    (idle_pack)
  );

  assign active_o = active_q;
  assign full_o   = full_q && active_q;
  assign idle_o   = !s1_valid_q && !s2_valid_q && !s3_valid_q && idle_pack;

endmodule
