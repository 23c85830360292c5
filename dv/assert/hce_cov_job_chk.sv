// hce_cov_job_chk: test-plan cover points seen at the dispatcher's job window (cover properties,
// bound into hce_disp_win; make coverage reads their counts, --coverage-user).
// Function : each cover property is named after its point of doc/testplan.rst (NAME, or
//            NAME__part for a point met in parts). Events: a job entering the window (operation,
//            algorithm, flags, lengths, addresses, CHAIN and TREE parameters), a STATUS word
//            that ends a window entry (its status and the entry's job), lane pairs running on
//            one core, SAMPLE jobs beside hash jobs, session parts on both lanes of one core.
// Latency  : sampled at the rising edge of clk_i (eclk); disabled in reset.
// Handshake: observes only.
// The checker reads only the fields its points need.
/* verilator lint_off UNUSEDSIGNAL */
module hce_cov_job_chk
  import hce_pkg::*;
  import hce_disp_pkg::*;
#(
    parameter  int unsigned DISPATCH_WINDOW = 16,
    parameter  int unsigned NUM_CORES       = 4,
    localparam int unsigned CoreIdxW        = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1
) (
    input logic clk_i,  // eclk
    input logic rst_ni,  // reset
    input logic alloc_i,  // job enters
    input hce_eng_cmd_t cmd_i,  // its command
    input logic done_valid_i,  // STATUS word
    input hce_done_t done_i,  // its status
    input hce_core_job_t [DISPATCH_WINDOW-1:0] job_i,  // window payload
    input logic [DISPATCH_WINDOW-1:0] running_i,  // entry RUN
    input logic [DISPATCH_WINDOW-1:0] pairs_i,  // SHA-224/256
    input logic [CoreIdxW-1:0] core_i        // entry core
    [DISPATCH_WINDOW],
    input logic [LANE_ID_W-1:0] lane_i        // entry lane
    [DISPATCH_WINDOW],
    input logic [DISPATCH_WINDOW-1:0] fill_i,  // entry issued
    input logic fill_bypass_i,
    input logic [CoreIdxW-1:0] fill_core_i,
    input logic [LANE_ID_W-1:0] fill_lane_i
);

  function automatic int unsigned block_bytes(hce_alg_e alg);
    case (alg)
      ALG_SHA224, ALG_SHA256: return 64;
      ALG_SHA384, ALG_SHA512, ALG_SHA512_224, ALG_SHA512_256: return 128;
      ALG_SHA3_224: return 144;
      ALG_SHA3_256, ALG_SHAKE256, ALG_CSHAKE256: return 136;
      ALG_SHA3_384: return 104;
      ALG_SHA3_512: return 72;
      default: return 168;
    endcase
  endfunction

  function automatic int unsigned digest_bytes(hce_alg_e alg);
    case (alg)
      ALG_SHA224, ALG_SHA512_224, ALG_SHA3_224: return 28;
      ALG_SHA256, ALG_SHA512_256, ALG_SHA3_256: return 32;
      ALG_SHA384, ALG_SHA3_384: return 48;
      default: return 64;
    endcase
  endfunction

  // Entering job.
  hce_desc_t          d;
  logic               hash;
  logic               sha256f;
  logic               sha512f;
  logic               keccak;
  logic               xof_alg;
  int unsigned        bsz;
  int unsigned        rem;
  hce_chain_params_t  chain_prm;
  hce_tree_params_t   tree_prm;
  hce_sample_params_t smp;

  assign d         = cmd_i.job.desc;
  assign hash      = alloc_i && (d.op == OP_HASH);
  assign sha256f   = (d.alg == ALG_SHA224) || (d.alg == ALG_SHA256);
  assign sha512f   = (d.alg inside {ALG_SHA384, ALG_SHA512, ALG_SHA512_224, ALG_SHA512_256});
  assign keccak    = d.alg[3];
  assign xof_alg   = (d.alg inside {ALG_SHAKE128, ALG_SHAKE256, ALG_CSHAKE128, ALG_CSHAKE256});
  assign bsz       = block_bytes(d.alg);
  assign rem       = d.src_len % bsz;
  assign chain_prm = hce_chain_params_t'(d.params);
  assign tree_prm  = hce_tree_params_t'(d.params);
  assign smp       = hce_sample_params_t'(d.params);

  // Ending entry (the STATUS word's job).
  hce_core_job_t ej;
  logic          ends;
  assign ej   = job_i[done_i.job_id[$clog2(DISPATCH_WINDOW)-1:0]];
  assign ends = done_valid_i;

  // Two SHA-224/256 jobs on the two lanes of one core, and the job ending on one of them.
  logic pair_running;
  logic pair_end_err;
  logic pair_end_abort;
  logic pair_uneven;
  logic pair_4k;
  logic smp_mixed;  // a SAMPLE job and a HASH job running at once
  logic sess_dual;  // SHA-256 session parts (restored) on both lanes of one core
  always_comb begin
    smp_mixed      = 1'b0;
    sess_dual      = 1'b0;
    pair_running   = 1'b0;
    pair_end_err   = 1'b0;
    pair_end_abort = 1'b0;
    pair_uneven    = 1'b0;
    pair_4k        = 1'b0;
    for (int unsigned i = 0; i < DISPATCH_WINDOW; i++) begin
      for (int unsigned j = 0; j < DISPATCH_WINDOW; j++) begin
        smp_mixed = smp_mixed || (running_i[i] && running_i[j] && job_i[i].op == OP_SAMPLE &&
                                  job_i[j].op == OP_HASH);
        sess_dual = sess_dual || (i != j && running_i[i] && running_i[j] &&
                                  core_i[i] == core_i[j] && lane_i[i] != lane_i[j] &&
                                  job_i[i].op == OP_HASH && job_i[j].op == OP_HASH &&
                                  job_i[i].alg == ALG_SHA256 && job_i[j].alg == ALG_SHA256 &&
                                  !job_i[i].flags.first && !job_i[j].flags.first);
        if (i != j && running_i[i] && running_i[j] && pairs_i[i] && pairs_i[j] &&
            core_i[i] == core_i[j] && lane_i[i] != lane_i[j]) begin
          pair_running = 1'b1;
          pair_4k = pair_4k || (job_i[i].src_len >= 4096 && job_i[j].src_len >= 4096);
          if ((job_i[i].src_len % 64 >= 56) && (job_i[j].src_len % 64 < 56) &&
              (job_i[i].src_len / 64 == job_i[j].src_len / 64)) begin
            pair_uneven = 1'b1;
          end
          if (ends && done_i.job_id == JOB_ID_W'(i)) begin
            pair_end_err   = pair_end_err || (done_i.status inside {ST_DATA_BUS, ST_DATA_ECC});
            pair_end_abort = pair_end_abort || (done_i.status == ST_ABORTED);
          end
        end
      end
    end
  end

  logic smp_alloc;  // a SAMPLE job enters
  logic smp_end;  // a SAMPLE job's STATUS word
  assign smp_alloc = alloc_i && d.op == OP_SAMPLE;
  assign smp_end   = ends && ej.op == OP_SAMPLE;

  // UC1_BOUNDARY_LENGTHS: the offset d = src_len - k * B of a HASH job within 9 bytes of a
  // block or rate boundary k * B with k >= 1, per mode; bin d[i] is the offset i - 9, so every
  // one of the 19 offsets must be met around at least one boundary in every one of the 14 modes.
  logic       bnd;
  logic [4:0] bnd_off;
  assign bnd = rst_ni && hash && ((rem <= 9 && d.src_len >= LEN_W'(bsz)) || (rem + 9 >= bsz));
  assign bnd_off = (rem <= 9) ? 5'(rem + 9) : 5'(rem + 9 - bsz);

  // The simulator's covergroup implementation declares members that -Wall reports as unused.
  /* verilator lint_off UNUSEDSIGNAL */
  covergroup cg_boundary @(posedge clk_i);
    UC1_BOUNDARY_LENGTHS__SHA224: coverpoint bnd_off iff (bnd && d.alg == ALG_SHA224) {
      bins d[] = {[0 : 18]};
    }
    UC1_BOUNDARY_LENGTHS__SHA256: coverpoint bnd_off iff (bnd && d.alg == ALG_SHA256) {
      bins d[] = {[0 : 18]};
    }
    UC1_BOUNDARY_LENGTHS__SHA384: coverpoint bnd_off iff (bnd && d.alg == ALG_SHA384) {
      bins d[] = {[0 : 18]};
    }
    UC1_BOUNDARY_LENGTHS__SHA512: coverpoint bnd_off iff (bnd && d.alg == ALG_SHA512) {
      bins d[] = {[0 : 18]};
    }
    UC1_BOUNDARY_LENGTHS__SHA512_224: coverpoint bnd_off iff (bnd && d.alg == ALG_SHA512_224) {
      bins d[] = {[0 : 18]};
    }
    UC1_BOUNDARY_LENGTHS__SHA512_256: coverpoint bnd_off iff (bnd && d.alg == ALG_SHA512_256) {
      bins d[] = {[0 : 18]};
    }
    UC1_BOUNDARY_LENGTHS__SHA3_224: coverpoint bnd_off iff (bnd && d.alg == ALG_SHA3_224) {
      bins d[] = {[0 : 18]};
    }
    UC1_BOUNDARY_LENGTHS__SHA3_256: coverpoint bnd_off iff (bnd && d.alg == ALG_SHA3_256) {
      bins d[] = {[0 : 18]};
    }
    UC1_BOUNDARY_LENGTHS__SHA3_384: coverpoint bnd_off iff (bnd && d.alg == ALG_SHA3_384) {
      bins d[] = {[0 : 18]};
    }
    UC1_BOUNDARY_LENGTHS__SHA3_512: coverpoint bnd_off iff (bnd && d.alg == ALG_SHA3_512) {
      bins d[] = {[0 : 18]};
    }
    UC1_BOUNDARY_LENGTHS__SHAKE128: coverpoint bnd_off iff (bnd && d.alg == ALG_SHAKE128) {
      bins d[] = {[0 : 18]};
    }
    UC1_BOUNDARY_LENGTHS__SHAKE256: coverpoint bnd_off iff (bnd && d.alg == ALG_SHAKE256) {
      bins d[] = {[0 : 18]};
    }
    UC1_BOUNDARY_LENGTHS__CSHAKE128: coverpoint bnd_off iff (bnd && d.alg == ALG_CSHAKE128) {
      bins d[] = {[0 : 18]};
    }
    UC1_BOUNDARY_LENGTHS__CSHAKE256: coverpoint bnd_off iff (bnd && d.alg == ALG_CSHAKE256) {
      bins d[] = {[0 : 18]};
    }
  endgroup

  cg_boundary u_cg_boundary = new();
  /* verilator lint_on UNUSEDSIGNAL */

  logic aux_err;  // a read error of a cSHAKE job with N or S
  assign aux_err = ends && done_i.status == ST_DATA_BUS &&
      ej.alg inside {ALG_CSHAKE128, ALG_CSHAKE256} && (ej.aux_len0 + ej.aux_len1 != 0);

  `define HCE_COV(name, expr) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (expr));

  `HCE_COV(UC1_SMOKE__SHA256, hash && d.alg == ALG_SHA256)
  `HCE_COV(UC1_SMOKE__SHA3_256, hash && d.alg == ALG_SHA3_256)
  `HCE_COV(UC1_ALL_MODES__SHA224, hash && d.alg == ALG_SHA224)
  `HCE_COV(UC1_ALL_MODES__SHA256, hash && d.alg == ALG_SHA256)
  `HCE_COV(UC1_ALL_MODES__SHA384, hash && d.alg == ALG_SHA384)
  `HCE_COV(UC1_ALL_MODES__SHA512, hash && d.alg == ALG_SHA512)
  `HCE_COV(UC1_ALL_MODES__SHA512_224, hash && d.alg == ALG_SHA512_224)
  `HCE_COV(UC1_ALL_MODES__SHA512_256, hash && d.alg == ALG_SHA512_256)
  `HCE_COV(UC1_ALL_MODES__SHA3_224, hash && d.alg == ALG_SHA3_224)
  `HCE_COV(UC1_ALL_MODES__SHA3_256, hash && d.alg == ALG_SHA3_256)
  `HCE_COV(UC1_ALL_MODES__SHA3_384, hash && d.alg == ALG_SHA3_384)
  `HCE_COV(UC1_ALL_MODES__SHA3_512, hash && d.alg == ALG_SHA3_512)
  `HCE_COV(UC1_ALL_MODES__SHAKE128, hash && d.alg == ALG_SHAKE128)
  `HCE_COV(UC1_ALL_MODES__SHAKE256, hash && d.alg == ALG_SHAKE256)
  `HCE_COV(UC1_ALL_MODES__CSHAKE128, hash && d.alg == ALG_CSHAKE128)
  `HCE_COV(UC1_ALL_MODES__CSHAKE256, hash && d.alg == ALG_CSHAKE256)
  `HCE_COV(UC1_ALL_MODES__QUEUE1, hash && cmd_i.job.queue == QID_W'(1))
  `HCE_COV(UC1_BOUNDARY_LENGTHS__FAR, hash && d.src_len >= 4096 && (rem <= 9 || rem + 9 >= bsz))
  `HCE_COV(UC1_SHA2_LENGTH_FIELD_SPILL__64, hash && sha256f && rem >= 56)
  `HCE_COV(UC1_SHA2_LENGTH_FIELD_SPILL__128, hash && sha512f && rem >= 112)
  `HCE_COV(UC1_EMPTY_MESSAGE__SHA2, hash && !keccak && d.src_len == 0)
  `HCE_COV(UC1_EMPTY_MESSAGE__KECCAK, hash && keccak && d.src_len == 0)
  `HCE_COV(UC1_RANDOM_0_8K, hash && d.src_len > 4096 && d.src_len <= 8192)
  `HCE_COV(UC1_XOF_ANY_LENGTH__ONE_BYTE, hash && xof_alg && d.out_len == 1)
  `HCE_COV(UC1_XOF_ANY_LENGTH__DEFAULT, hash && xof_alg && d.out_len == 0)
  `HCE_COV(UC1_XOF_ANY_LENGTH__MULTI_BLOCK, hash && xof_alg && d.out_len > 2 * bsz)
  `HCE_COV(UC1_TRUNCATION, hash && !xof_alg && d.out_len != 0 && d.out_len < digest_bytes(d.alg))
  `HCE_COV(
      UC1_CSHAKE_N_S__EMPTY,
      hash && d.alg inside {ALG_CSHAKE128, ALG_CSHAKE256} && d.aux_len0 == 0 && d.aux_len1 == 0)
  `HCE_COV(
      UC1_CSHAKE_N_S__SHORT,
      hash && d.alg inside {ALG_CSHAKE128, ALG_CSHAKE256} && d.aux_len0 != 0 && d.aux_len1 != 0)
  `HCE_COV(UC1_CSHAKE_N_S__LONG_S,
           hash && d.alg inside {ALG_CSHAKE128, ALG_CSHAKE256} && d.aux_len1 > 168)
  `HCE_COV(UC1_UNALIGNED_BUFFERS__SRC, hash && d.src_addr[3:0] != 4'd0)
  `HCE_COV(UC1_UNALIGNED_BUFFERS__DST, hash && d.dst_addr[3:0] != 4'd0)
  `HCE_COV(UC1_PAGE_CROSSING, hash && 32'(d.src_addr[11:0]) + d.src_len > 32'd4096)
  `HCE_COV(Q_FENCE, alloc_i && d.flags.fence)
  `HCE_COV(UC2_CHAIN__ANY, alloc_i && d.op == OP_CHAIN)
  `HCE_COV(UC2_CHAIN__STEPS_255, alloc_i && d.op == OP_CHAIN && chain_prm.steps == 8'd255)
  `HCE_COV(UC2_CHAIN__SHA512, alloc_i && d.op == OP_CHAIN && d.alg == ALG_SHA512)
  `HCE_COV(UC2_CHAIN__SHAKE256, alloc_i && d.op == OP_CHAIN && d.alg == ALG_SHAKE256)
  `HCE_COV(UC2_TREE__ANY, alloc_i && d.op == OP_TREE)
  `HCE_COV(UC2_TREE__LEAVES_GT_64, alloc_i && d.op == OP_TREE && tree_prm.leaf_count > 16'd64)
  `HCE_COV(UC2_TREE__SHA512, alloc_i && d.op == OP_TREE && d.alg == ALG_SHA512)
  `HCE_COV(UC2_TREE__SHAKE256, alloc_i && d.op == OP_TREE && d.alg == ALG_SHAKE256)
  // Every CHAIN and TREE job restores its midstate context from the context store: one that
  // ends OK read it, one that ends CTX_ECC met an uncorrectable word in it.
  `HCE_COV(CTS_CTX_READS__CHAIN, ends && done_i.status == ST_OK && ej.op == OP_CHAIN)
  `HCE_COV(CTS_CTX_READS__TREE, ends && done_i.status == ST_OK && ej.op == OP_TREE)
  `HCE_COV(CTS_CTX_READS__CTX_ECC,
           ends && done_i.status == ST_CTX_ECC && ej.op inside {OP_CHAIN, OP_TREE})
  `HCE_COV(UC2_CTX_DUAL_LANE, sess_dual)
  `HCE_COV(
      SAMPLE_STANDARDS__ML_KEM_NTT,
      smp_alloc && smp.group_bits == 8'd12 && smp.width_bits == 8'd12 && smp.modulus == 32'd3329)
  `HCE_COV(
      SAMPLE_STANDARDS__ML_DSA_NTT,
      smp_alloc && smp.group_bits == 8'd24 && smp.width_bits == 8'd23 && smp.modulus == 32'd8380417)
  `HCE_COV(SAMPLE_STANDARDS__ML_DSA_ETA2, smp_alloc && smp.coef_fmt[5:4] == SAMPLE_MAP_ETA2)
  `HCE_COV(SAMPLE_STANDARDS__ML_DSA_ETA4, smp_alloc && smp.coef_fmt[5:4] == SAMPLE_MAP_ETA4)
  `HCE_COV(SAMPLE_EDGES__W_1, smp_alloc && smp.width_bits == 8'd1)
  `HCE_COV(SAMPLE_EDGES__W_G, smp_alloc && smp.width_bits == smp.group_bits)
  `HCE_COV(SAMPLE_EDGES__Q_1, smp_alloc && smp.modulus == 32'd1)
  `HCE_COV(SAMPLE_EDGES__Q_2W,
           smp_alloc && smp.width_bits <= 8'd24 && smp.modulus == (32'd1 << smp.width_bits))
  `HCE_COV(SAMPLE_EDGES__N_1, smp_alloc && smp.coef_count == 16'd1)
  `HCE_COV(SAMPLE_EDGES__N_MAX, smp_alloc && smp.coef_count == 16'(SAMPLE_COEF_MAX))
  `HCE_COV(SAMPLE_EDGES__SHAKE128, smp_alloc && d.alg == ALG_SHAKE128)
  `HCE_COV(SAMPLE_EDGES__SHAKE256, smp_alloc && d.alg == ALG_SHAKE256)
  `HCE_COV(SAMPLE_MIXED, smp_mixed)
  `HCE_COV(SAMPLE_ERRORS__DATA_BUS, smp_end && done_i.status == ST_DATA_BUS)
  // SAMPLE_ERRORS__WRITE_BUS is taken at the completion writer (hce_cov_smp_chk): the STATUS
  // word of a job whose data write fails is OK.
  `HCE_COV(SAMPLE_ERRORS__RETRY, smp_end && done_i.status == ST_RETRY)
  `HCE_COV(SAMPLE_ERRORS__STATE_PARITY, smp_end && done_i.status == ST_STATE_PARITY)
  `HCE_COV(SAMPLE_ERRORS__ABORTED, smp_end && done_i.status == ST_ABORTED)
  `HCE_COV(SAMPLE_RATE,
           smp_alloc && d.alg == ALG_SHAKE128 && smp.coef_count == 16'(SAMPLE_COEF_MAX))
  `HCE_COV(CTS_CTX_INVALID,
           ends && done_i.status == ST_CTX_INVALID && ej.op inside {OP_CHAIN, OP_TREE})
  `HCE_COV(UC2_PAIRING_RATE, pair_running)
  `HCE_COV(DISP_PLACEMENT_RULE__LANE1,
           (fill_i != '0 || fill_bypass_i) && fill_lane_i == LANE_ID_W'(1))
  `HCE_COV(DISP_PLACEMENT_RULE__LANE0,
           (fill_i != '0 || fill_bypass_i) && fill_lane_i == LANE_ID_W'(0))
  `HCE_COV(DISP_PLACEMENT_RULE__LAST_CORE,
           (fill_i != '0 || fill_bypass_i) && fill_core_i == CoreIdxW'(NUM_CORES - 1))
  `HCE_COV(UC3_HMAC_KMAC__HMAC, alloc_i && d.op == OP_HMAC)
  `HCE_COV(UC3_HMAC_KMAC__KMAC, alloc_i && d.op == OP_KMAC && !d.flags.xof)
  `HCE_COV(UC3_HMAC_KMAC__KMACXOF, alloc_i && d.op == OP_KMAC && d.flags.xof)
  `HCE_COV(UC3_CTX_INVALID_AFTER_ZEROIZE,
           ends && done_i.status == ST_CTX_INVALID && ej.op inside {OP_HMAC, OP_KMAC})
  `HCE_COV(UC4_MAC_SESSIONS__HMAC, alloc_i && d.op == OP_HMAC && !(d.flags.first && d.flags.last))
  `HCE_COV(UC4_MAC_SESSIONS__KMAC, alloc_i && d.op == OP_KMAC && !(d.flags.first && d.flags.last))
  `HCE_COV(UC4_SESSIONS__FIRST, hash && d.flags.first && !d.flags.last)
  `HCE_COV(UC4_SESSIONS__UPDATE, hash && !d.flags.first && !d.flags.last && !d.flags.squeeze)
  `HCE_COV(UC4_SESSIONS__LAST, hash && !d.flags.first && d.flags.last)
  `HCE_COV(UC4_SESSIONS__SQUEEZE, hash && d.flags.squeeze)
  `HCE_COV(UC4_CTX_INVALID, ends && done_i.status == ST_CTX_INVALID && ej.op == OP_HASH)
  `HCE_COV(UC5_PARITY_RETRY, ends && done_i.status == ST_RETRY)
  `HCE_COV(UC5_AXI_AUX_READ_ERROR, aux_err)
  `HCE_COV(CC_PAIRED_LANE_POISON_ABORT__ERROR, pair_end_err)
  `HCE_COV(CC_PAIRED_LANE_POISON_ABORT__ABORT, pair_end_abort)
  `HCE_COV(CC_CTX_SAVE_PARTIAL_SQUEEZE__SQUEEZE, hash && xof_alg && d.flags.squeeze)
  `HCE_COV(CC_CTX_SAVE_PARTIAL_SQUEEZE__PARTIAL,
           hash && xof_alg && d.flags.last && !d.flags.first && d.out_len != 0 && d.out_len < bsz)
  `HCE_COV(CC_PAIRED_UNEVEN_LENGTH_SPILL, pair_uneven)
  `HCE_COV(PERF_HMAC_LATENCY, alloc_i && d.op == OP_HMAC && d.src_len == 64)
  `HCE_COV(PERF_SHA256_DUAL_72, pair_4k)
  `HCE_COV(PERF_SHA512_88, hash && d.alg == ALG_SHA512 && d.src_len >= 4096)
  `HCE_COV(PERF_SHAKE256_28, hash && d.alg == ALG_SHAKE256 && d.src_len >= 4096)
  `HCE_COV(PERF_CHAIN_2500, alloc_i && d.op == OP_CHAIN && chain_prm.steps == 8'd15)
  `HCE_COV(PERF_TREE_4096, alloc_i && d.op == OP_TREE && tree_prm.leaf_count >= 16'd1024)

  `undef HCE_COV

endmodule
/* verilator lint_on UNUSEDSIGNAL */
