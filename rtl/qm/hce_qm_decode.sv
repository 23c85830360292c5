// hce_qm_decode: descriptor decode and validation of the queue manager.
// Function : checks one descriptor read from the prefetch buffer and builds the launch entry.
//            Status priority: ABORTED (queue aborting at the grant), DESC_BUS (a beat had
//            SLVERR or DECERR), DESC_ECC (uncorrectable buffer error), DESC_INVALID (first
//            failing check, detail code from hce_qm_pkg), else OK (entry is a job). The
//            checks: every reserved field zero; op known; alg known and allowed for the op
//            (HASH any, HMAC SHA-2 only, KMAC cSHAKE128/256 only, CHAIN and TREE no cSHAKE);
//            flags legal; ctx_slot < NUM_CONTEXTS where a context is used; key_slot < NUM_KEYS
//            for HMAC and KMAC; out_len within the digest size of fixed-output modes;
//            addresses below 2^ADDR_W; parameter bytes zero except for CHAIN and TREE; the
//            CHAIN and TREE rules of the specification (parameters, offsets inside the template,
//            template size with its padding, lengths; QM_DET_PARAMS); KMAC aux_len0 zero; the
//            SAMPLE rules (SHAKE128/256, one-shot, no auxiliary buffer, the sampling parameters
//            and out_len = N x coefficient bytes); the masked flag only with MASKED_KECCAK, on
//            a one-shot HASH of SHA-3, SHAKE or cSHAKE or a one-shot KMAC (QM_DET_RSVD_FLAGS
//            otherwise). With a bus or uncorrectable error the tag is 0. VERIFY: the verify
//            flag is legal; vfy.en = flag or queue policy; the stamp carries mode, reserved
//            core and, for a verified job, the compare time-out.
// Latency  : combinational; the caller registers the result (the output FIFO).
// Handshake: none.
module hce_qm_decode
  import hce_pkg::*;
  import hce_qm_pkg::*;
#(
    parameter int unsigned NUM_CONTEXTS  = 64,
    parameter int unsigned NUM_KEYS      = 16,
    parameter bit          VERIFY        = 0,   // recomputation: the verify flag is legal
    parameter bit          MASKED_KECCAK = 0    // descriptor flag masked legal (see above)
) (
    input  hce_desc_t     desc_i,        // descriptor (corrected buffer read data)
    input  hce_qm_meta_t  meta_i,        // grant side information
    input  logic          vfy_policy_i,  // the queue's VERIFY policy (QREG_CTRL[2])
    input  hce_vfy_cfg_t  vfy_cfg_i,     // VERIFY_CTRL, VERIFY_TIMEOUT
    input  logic          uncorr_i,      // uncorrectable error in any word of the descriptor
    output hce_qm_entry_t entry_o        // decoded launch entry
);

  // SAMPLE (a block of its own below)
  hce_sample_params_t        sample_params;
  logic                      op_sample;
  logic                      masked_ok;  // the masked flag is legal on this descriptor
  logic                      op_known;
  logic                      sample_alg_bad;
  logic                      sample_flags_bad;
  logic                      sample_bad;
  logic                      sample_len_bad;
  logic               [24:0] sample_q_max;  // 2^w for a valid w (1..24)
  logic               [12:0] sample_out_len;  // N x coefficient bytes (N < 2^11, shift only)

  localparam int unsigned HI_ADDR_W = 64 - ADDR_W;  // descriptor address bits above ADDR_W

  hce_chain_params_t        chain_params;
  hce_tree_params_t         tree_params;
  logic                     op_chain_tree;
  logic                     op_keyed;
  logic                     alg_ok_for_op;
  logic                     xof_capable;
  logic                     flags_bad;
  logic                     ctx_used;
  logic                     fixed_output;
  logic              [ 7:0] digest_bytes;
  logic                     out_len_bad;
  logic                     addr_bad;
  logic              [ 7:0] chain_tmpl_max;  // template bytes of one block with its padding
  logic              [ 7:0] tree_tmpl_max;  // two blocks (SHA-2) or one rate block (Keccak)
  logic              [19:0] tree_src_len;  // leaf_count * node_len (in range: 4096 x 64)
  logic                     chain_bad;
  logic                     chain_len_bad;
  logic                     chain_off_bad;
  logic                     tree_bad;
  logic                     tree_len_bad;
  logic                     tree_off_bad;
  logic                     params_bad;
  logic              [15:1] fail;  // fail[i]: check with detail code i failed
  hce_qm_detail_e           detail;

  assign chain_params  = hce_chain_params_t'(desc_i.params);
  assign tree_params   = hce_tree_params_t'(desc_i.params);
  assign op_chain_tree = (desc_i.op == OP_CHAIN) || (desc_i.op == OP_TREE);
  assign op_keyed      = (desc_i.op == OP_HMAC) || (desc_i.op == OP_KMAC);
  assign digest_bytes  = alg_digest_bytes(desc_i.alg);

  // Algorithm per operation.
  always_comb begin
    unique case (desc_i.op)
      OP_HMAC: alg_ok_for_op = !alg_is_keccak(desc_i.alg);
      OP_KMAC: alg_ok_for_op = (desc_i.alg == ALG_CSHAKE128) || (desc_i.alg == ALG_CSHAKE256);
      OP_CHAIN, OP_TREE:
      alg_ok_for_op = (desc_i.alg != ALG_CSHAKE128) && (desc_i.alg != ALG_CSHAKE256);
      OP_SAMPLE: alg_ok_for_op = !sample_alg_bad;
      default: alg_ok_for_op = 1'b1;
    endcase
  end

  // Flags: xof only with KMAC; squeeze only for an XOF and never with first; CHAIN and TREE
  // are one-shot (first and last, no squeeze).
  assign xof_capable = ((desc_i.op == OP_HASH) && alg_is_xof(
      desc_i.alg
  )) || ((desc_i.op == OP_KMAC) && desc_i.flags.xof);
  assign flags_bad = (desc_i.flags.xof && (desc_i.op != OP_KMAC)) ||
                     (desc_i.flags.squeeze && (desc_i.flags.first || !xof_capable)) ||
                     (op_chain_tree && !(desc_i.flags.first && desc_i.flags.last &&
                                         !desc_i.flags.squeeze)) || sample_flags_bad;

  // A context is used by every session part that is not one-shot, by a squeeze, and by CHAIN
  // and TREE (cached prefix midstate).
  assign ctx_used = op_chain_tree || desc_i.flags.squeeze ||
                    !(desc_i.flags.first && desc_i.flags.last);

  // Fixed-output modes: everything except XOF algorithms and KMAC (whose L is out_len).
  assign fixed_output = (desc_i.op != OP_KMAC) && !alg_is_xof(desc_i.alg);
  assign out_len_bad  = (fixed_output &&
                         ((desc_i.out_len[LEN_W-1:8] != '0) ||
                          (desc_i.out_len[7:0] > digest_bytes))) || sample_len_bad;

  assign addr_bad = (desc_i.src_addr[63-:HI_ADDR_W] != '0) ||
                    (desc_i.dst_addr[63-:HI_ADDR_W] != '0) ||
                    (desc_i.aux_addr[63-:HI_ADDR_W] != '0);

  // Template limits: one block less the padding's 0x80 byte and length field (8 bytes for
  // SHA-224/256, 16 for the SHA-512 family), or one rate block less the sponge padding byte.
  always_comb begin
    if (alg_is_keccak(desc_i.alg)) begin
      chain_tmpl_max = alg_block_bytes(desc_i.alg) - 8'd1;
      tree_tmpl_max  = alg_block_bytes(desc_i.alg) - 8'd1;
    end else if (alg_is_sha256_family(desc_i.alg)) begin
      chain_tmpl_max = 8'd55;
      tree_tmpl_max  = 8'd119;
    end else begin
      chain_tmpl_max = 8'd111;
      tree_tmpl_max  = 8'd239;
    end
  end

  // CHAIN: counter, second counter and feedback bytes inside the template.
  assign chain_off_bad = ((17'(chain_params.ctr_off0) + 17'(chain_params.ctr_width)) >
                          17'(desc_i.aux_len0)) ||
                         ((chain_params.ctr_off1 != 8'hFF) &&
                          ((17'(chain_params.ctr_off1) + 17'(chain_params.ctr_width)) >
                           17'(desc_i.aux_len0))) ||
                         ((17'(chain_params.fb_off) + 17'(chain_params.fb_len)) >
                          17'(desc_i.aux_len0));
  assign chain_len_bad = (desc_i.aux_len0 == '0) || (desc_i.aux_len0 > 16'(chain_tmpl_max)) ||
                         (desc_i.aux_len1 != '0) || (desc_i.src_len != '0);
  assign chain_bad = (chain_params.rsvd != '0) || (chain_params.rsvd_hi != '0) ||
                     (chain_params.steps == '0) || (chain_params.ctr_width == '0) ||
                     (chain_params.ctr_width > 8'd4) || (chain_params.fb_len == '0) ||
                     (chain_params.fb_len > digest_bytes) || chain_off_bad || chain_len_bad;

  // TREE: the source holds exactly the leaves; children, height and index inside the template.
  // The product is exact whenever leaf_count and node_len are in range (else the check fails
  // on them anyway): a 13 x 7-bit multiply from the decode's registered input.
  assign tree_src_len = 20'(tree_params.leaf_count[12:0]) * 20'(tree_params.node_len[6:0]);
  assign tree_off_bad = ((17'(tree_params.child_off) + 17'({tree_params.node_len, 1'b0})) >
                         17'(desc_i.aux_len0)) ||
                        ((tree_params.height_off != 8'hFF) &&
                         (16'(tree_params.height_off) >= desc_i.aux_len0)) ||
                        ((tree_params.index_off != 8'hFF) &&
                         ((17'(tree_params.index_off) + 17'd4) > 17'(desc_i.aux_len0)));
  assign tree_len_bad = (desc_i.aux_len0 == '0) || (desc_i.aux_len0 > 16'(tree_tmpl_max)) ||
                        (desc_i.aux_len1 != '0) || (desc_i.src_len != 32'(tree_src_len)) ||
                        ((desc_i.out_len != '0) && (desc_i.out_len != 32'(tree_params.node_len)));
  assign tree_bad = (tree_params.rsvd != '0) || (tree_params.leaf_count == '0) ||
                    (tree_params.leaf_count > 16'(TREE_LEAVES_MAX)) ||
                    (tree_params.node_len == '0) || (tree_params.node_len > digest_bytes) ||
                    (tree_params.scratch_addr[63-:HI_ADDR_W] != '0) ||
                    (tree_params.scratch_addr[5:0] != '0) || tree_off_bad || tree_len_bad;
  // ---------------------------------------------------------------------------------------------
  // SAMPLE: a one-shot SHAKE128/256 job (first and last, no squeeze, context and key slots
  // unused), seed in the source buffer, no auxiliary buffer. Parameters: g in {4, 8, 12, 16,
  // 24}, 1 <= w <= g, 1 <= q <= 2^w, 1 <= N <= SAMPLE_COEF_MAX, 2 or 4 coefficient bytes (2
  // only with q <= 2^16), map NONE, or ETA2 / ETA4 with g = w = 4 and q = 15 / 9; reserved
  // bytes and format bits zero. out_len must be N x coefficient bytes (QM_DET_OUT_LEN).
  // Accepted only in a build with FEAT_SAMPLE; else the operation is unknown (QM_DET_OP).
  // ---------------------------------------------------------------------------------------------
  assign sample_params = hce_sample_params_t'(desc_i.params);
  assign op_sample = (desc_i.op == OP_SAMPLE) && HCE_FEATURES[FEAT_SAMPLE];
  assign op_known = (desc_i.op <= OP_TREE) || op_sample;
  assign sample_alg_bad = (desc_i.alg != ALG_SHAKE128) && (desc_i.alg != ALG_SHAKE256);
  assign sample_flags_bad = op_sample &&
      !(desc_i.flags.first && desc_i.flags.last && !desc_i.flags.squeeze);
  // 2^w as a one-hot vector (w checked to 1..24 beside it).
  always_comb begin
    sample_q_max = '0;
    for (int unsigned b = 1; b <= 24; b++) begin
      if (sample_params.width_bits == 8'(b)) begin
        sample_q_max[b] = 1'b1;
      end
    end
  end
  assign sample_out_len = (sample_params.coef_fmt[2:0] == 3'd4) ?
      {sample_params.coef_count[10:0], 2'b00} : {1'b0, sample_params.coef_count[10:0], 1'b0};
  // Checked for a valid coefficient size only (another size fails the parameter rule).
  assign sample_len_bad = op_sample && (desc_i.out_len != 32'(sample_out_len)) &&
      ((sample_params.coef_fmt[2:0] == 3'd2) || (sample_params.coef_fmt[2:0] == 3'd4));
  always_comb begin
    sample_bad = 1'b0;
    if ((sample_params.rsvd != '0) || (sample_params.coef_fmt[7:6] != '0) ||
        (sample_params.coef_fmt[3] != 1'b0)) begin
      sample_bad = 1'b1;
    end
    if (!(sample_params.group_bits inside {8'd4, 8'd8, 8'd12, 8'd16, 8'd24}) ||
        (sample_params.width_bits == '0) ||
        (sample_params.width_bits > sample_params.group_bits)) begin
      sample_bad = 1'b1;
    end
    if ((sample_params.modulus == '0) || (sample_params.modulus > 32'(sample_q_max))) begin
      sample_bad = 1'b1;
    end
    if ((sample_params.coef_count == '0) || (sample_params.coef_count > 16'(SAMPLE_COEF_MAX))) begin
      sample_bad = 1'b1;
    end
    unique case (sample_params.coef_fmt[2:0])
      3'd2: if (sample_params.modulus > 32'h0001_0000) sample_bad = 1'b1;
      3'd4: ;
      default: sample_bad = 1'b1;
    endcase
    unique case (sample_params.coef_fmt[5:4])
      SAMPLE_MAP_NONE: ;
      SAMPLE_MAP_ETA2:
      if ((sample_params.group_bits != 8'd4) || (sample_params.width_bits != 8'd4) ||
          (sample_params.modulus != 32'd15)) begin
        sample_bad = 1'b1;
      end
      SAMPLE_MAP_ETA4:
      if ((sample_params.group_bits != 8'd4) || (sample_params.width_bits != 8'd4) ||
          (sample_params.modulus != 32'd9)) begin
        sample_bad = 1'b1;
      end
      default: sample_bad = 1'b1;
    endcase
    // No auxiliary buffer.
    if ((desc_i.aux_len0 != '0) || (desc_i.aux_len1 != '0)) begin
      sample_bad = 1'b1;
    end
  end

  // Masked jobs: Keccak-family HASH and KMAC jobs. Sessions, CHAIN and TREE are specified for
  // masked jobs (two-share save and restore, shared feedback) but not built in this release.
  assign masked_ok = MASKED_KECCAK && alg_is_keccak(
      desc_i.alg
  ) && ((desc_i.op == OP_HASH) || (desc_i.op == OP_KMAC)) && desc_i.flags.first &&
      desc_i.flags.last && !desc_i.flags.squeeze;

  always_comb begin
    unique case (desc_i.op)
      OP_CHAIN:  params_bad = chain_bad;
      OP_TREE:   params_bad = tree_bad;
      OP_SAMPLE: params_bad = op_sample && sample_bad;
      default:   params_bad = 1'b0;
    endcase
  end

  always_comb begin
    fail[QM_DET_RSVD_BYTE3]    = desc_i.rsvd0 != '0;
    fail[QM_DET_RSVD_BYTES6_7] = desc_i.rsvd1 != '0;
    fail[QM_DET_RSVD_FLAGS]    = (desc_i.verify && !VERIFY) || (desc_i.masked && !masked_ok);
    fail[QM_DET_RSVD_ALG]      = desc_i.alg_rsvd != '0;
    fail[QM_DET_OP]            = !op_known;
    fail[QM_DET_ALG]           = !alg_valid(desc_i.alg);
    fail[QM_DET_ALG_FOR_OP]    = !alg_ok_for_op;
    fail[QM_DET_FLAGS]         = flags_bad;
    fail[QM_DET_CTX_SLOT]      = ctx_used && (desc_i.ctx_slot >= 8'(NUM_CONTEXTS));
    fail[QM_DET_KEY_SLOT]      = op_keyed && (desc_i.key_slot >= 8'(NUM_KEYS));
    fail[QM_DET_OUT_LEN]       = out_len_bad;
    fail[QM_DET_ADDR]          = addr_bad;
    fail[QM_DET_PARAMS_SET]    = !op_chain_tree && !op_sample && (desc_i.params != '0);
    fail[QM_DET_PARAMS]        = params_bad;
    fail[QM_DET_AUX_LEN]       = (desc_i.op == OP_KMAC) && (desc_i.aux_len0 != '0);
  end

  // Lowest failing check.
  always_comb begin
    detail = QM_DET_NONE;
    for (int i = 15; i >= 1; i--) begin
      if (fail[i]) begin
        detail = hce_qm_detail_e'(16'(i));
      end
    end
  end

  if (!VERIFY) begin : gen_no_vfy
    logic unused_vfy;
    assign unused_vfy = ^{vfy_policy_i, vfy_cfg_i};
  end

  always_comb begin
    entry_o         = '0;
    entry_o.counted = !meta_i.aborted;
    entry_o.queue   = meta_i.queue;
    entry_o.sq_idx  = meta_i.sq_idx;
    entry_o.desc    = desc_i;
    entry_o.out_len = (desc_i.out_len == '0) ? LEN_W'(digest_bytes) : desc_i.out_len;
    // Recomputation: resolved here, so the stamp stays fixed while the entry waits for the
    // job port (a CSR write after the decode applies to later jobs).
    if (VERIFY) begin
      entry_o.vfy.en       = desc_i.verify || vfy_policy_i;
      entry_o.vfy.cfg.mode = vfy_cfg_i.mode;
      entry_o.vfy.cfg.core = vfy_cfg_i.core;
      entry_o.vfy.cfg.tmo  = entry_o.vfy.en ? vfy_cfg_i.tmo : '0;
    end
    // A TREE job writes its root: node_len bytes.
    if (desc_i.op == OP_TREE) begin
      entry_o.out_len = LEN_W'(tree_params.node_len);
    end
    // The tag of a descriptor that came with SLVERR or DECERR (AXI leaves the data of such
    // beats undefined) or has an uncorrectable buffer error is unknown: its completion
    // (DESC_BUS, DESC_ECC, or ABORTED) carries tag 0 and is identified by its SQ index.
    if (meta_i.resp[1] || uncorr_i) begin
      entry_o.desc.tag = '0;
    end
    if (meta_i.aborted) begin
      entry_o.status = ST_ABORTED;
    end else if (meta_i.resp[1]) begin
      entry_o.status = ST_DESC_BUS;
      entry_o.detail = 16'(meta_i.resp);
    end else if (uncorr_i) begin
      entry_o.status = ST_DESC_ECC;
      entry_o.detail = meta_i.buf_addr;
    end else if (detail != QM_DET_NONE) begin
      entry_o.status = ST_DESC_INVALID;
      entry_o.detail = detail;
    end else begin
      entry_o.status = ST_OK;
      entry_o.is_job = 1'b1;
    end
  end

endmodule
