// hce_cluster_dec: job decode of one core cluster (combinational).
// Function : from the offered core job: the lane rule (SHA-224/256 HASH, HMAC and CHAIN on the
//            job's lane and pairable; a SHA-224/256 TREE of fewer than TREE_PAIR_LEAVES leaves
//            on lane 0 and pairable; a larger one on both lanes (paired tree); KMAC and every
//            other job on lane 0 with both lanes idle), whether this build runs it, its session part, the kind of its passes (HASH,
//            MAC with a key, CHAIN or TREE through the chain and tree sequencer), the resolved
//            output length, and the descriptors started in the accept cycle: the sequencer job
//            (cSHAKE N || S or KMAC S, then the source; the template of CHAIN and TREE to the
//            chain and tree sequencer), the padding job of a HASH part and the chain and tree
//            sequencer job. A SAMPLE job runs as a one-shot SHAKE job with an unbounded output
//            (the sampler ends it).
// Latency  : none (combinational).
// Handshake: none.
module hce_cluster_dec
  import hce_pkg::*;
  import hce_cluster_pkg::*;
#(
    parameter logic [31:0] FEATURES = HCE_FEATURES,  // FEAT_* bits: functions this build runs
    parameter int unsigned TREE_JOBS = 1  // tree contexts per core (1 or 2)
) (
    input  hce_core_job_t                 job_i,            // offered job
    output logic          [LANE_ID_W-1:0] dec_lane_o,       // lane that runs it
    output logic                          dec_pairs_o,      // SHA-224/256 beside another
    output logic                          dec_tree_pair_o,  // TREE on both lanes
    output logic                          dec_supported_o,  // this build runs it
    output logic                          dec_sqz_o,        // squeeze part
    output logic                          dec_part_o,       // non-final part: save absorb
    output logic                          dec_cont_o,       // continues a saved context
    output logic                          dec_first_o,      // frames the MAC prefix
    output logic                          dec_mac_o,        // HMAC or KMAC: key slot used
    output logic                          dec_kmac_o,       // KMAC
    output logic                          dec_pass_o,       // CHAIN or TREE
    output logic                          dec_tree_o,       // TREE
    output logic                          dec_cts_o,        // uses the chain or tree unit
    output logic                          dec_outer_o,      // HMAC with an outer pass
    output logic                          dec_plain_o,      // cSHAKE with empty N and S
    output logic                          dec_save_sqz_o,   // saves the squeeze state
    output logic          [    LEN_W-1:0] dec_out_len_o,    // resolved output length
    output logic                          dec_seq_start_o,  // start the sequencer
    output hce_seq_job_t                  dec_seq_job_o,    // ... with these segments
    output logic                          dec_pad_start_o,  // start the padding unit
    output hce_pad_job_t                  dec_pad_job_o,    // ... with this job
    output hce_cts_job_t                  dec_cts_job_o     // chain and tree job
);

  logic             op_hash;
  logic             hmac;
  logic             run_hash;
  logic             run_hmac;
  logic             run_kmac;
  logic             run_pass;
  logic             alg_ok;
  logic             keccak;
  logic             is_cshake;
  logic             sha256;
  logic             sqz;
  logic             cont;
  logic [     16:0] aux_len;
  logic [LEN_W-1:0] digest_len;
  logic             xof_alg;
  // SAMPLE: a one-shot SHAKE128/256 job whose XOF output goes to the sampler.
  logic             op_sample;
  logic             run_sample;

  assign op_hash = (job_i.op == OP_HASH);
  assign op_sample = (job_i.op == OP_SAMPLE);
  assign hmac = (job_i.op == OP_HMAC);
  assign dec_kmac_o = (job_i.op == OP_KMAC);
  assign dec_tree_o = (job_i.op == OP_TREE);
  assign dec_pass_o = (job_i.op == OP_CHAIN) || dec_tree_o;
  assign dec_mac_o = hmac || dec_kmac_o;
  assign is_cshake = (job_i.alg == ALG_CSHAKE128) || (job_i.alg == ALG_CSHAKE256);
  assign sha256 = alg_is_sha256_family(job_i.alg);
  assign xof_alg = alg_is_xof(job_i.alg);
  assign alg_ok = alg_valid(job_i.alg);
  assign keccak = alg_is_keccak(job_i.alg);

  // A TREE runs on lane 0 (the node stack and the tree's reads are there). A SHA-224/256 tree
  // of TREE_PAIR_LEAVES or more takes lane 1 too (two nodes at once); a smaller one leaves
  // lane 1 to a SHA-224/256 job. Other TREE jobs and KMAC have the whole core.
  hce_tree_params_t tree_prm;
  logic tree_small;
  assign tree_prm = hce_tree_params_t'(job_i.params);
  assign tree_small = (tree_prm.leaf_count < 16'(TREE_PAIR_LEAVES));
  assign dec_tree_pair_o = dec_tree_o && sha256 && !tree_small;
  assign dec_pairs_o = sha256 && !dec_kmac_o && (!dec_tree_o || tree_small);
  // With two tree contexts a small SHA-224/256 tree runs on the job's lane (lane 1 on context
  // 1), as the other jobs of the class.
  assign dec_lane_o = (dec_pairs_o && (!dec_tree_o || (TREE_JOBS == 2))) ? job_i.lane : '0;

  // The xof flag belongs to KMAC only; HMAC is fixed-output (no squeeze part) over SHA-2;
  // KMAC is cSHAKE; CHAIN and TREE run every algorithm but cSHAKE. A function whose FEAT_*
  // bit is clear ends ST_UNSUPPORTED.
  assign run_hash = op_hash && !job_i.flags.xof;
  assign run_hmac = hmac && FEATURES[FEAT_HMAC] && !keccak && !job_i.flags.xof &&
      !job_i.flags.squeeze;
  assign run_kmac = dec_kmac_o && FEATURES[FEAT_KMAC] && is_cshake;
  assign run_pass = !is_cshake && !job_i.flags.xof && (dec_tree_o ? FEATURES[FEAT_TREE] :
      FEATURES[FEAT_CHAIN]);
  // SAMPLE runs as a one-shot SHAKE job (first and last, no squeeze or xof flag).
  assign run_sample = op_sample && FEATURES[FEAT_SAMPLE] &&
      ((job_i.alg == ALG_SHAKE128) || (job_i.alg == ALG_SHAKE256)) && !job_i.flags.xof &&
      job_i.flags.first && job_i.flags.last && !job_i.flags.squeeze;
  assign dec_supported_o = alg_ok && (run_hash || run_hmac || run_kmac ||
      (dec_pass_o && run_pass) || run_sample);

  // Session part: squeeze wins; first + last is a one-shot job (no context). A CHAIN or TREE
  // job is always one-shot.
  assign sqz = job_i.flags.squeeze && !dec_pass_o;
  assign dec_sqz_o = sqz;
  assign dec_part_o = !sqz && !job_i.flags.last && !dec_pass_o;
  assign cont = (sqz || !job_i.flags.first) && !dec_pass_o;
  assign dec_cont_o = cont;
  assign dec_first_o = !cont;
  assign dec_outer_o = hmac && job_i.flags.last && !sqz;
  assign dec_cts_o = dec_pass_o || dec_outer_o;

  // Auxiliary segment: the cSHAKE N || S and the KMAC S belong to the first part only; the
  // template of a CHAIN or TREE job goes to the chain and tree sequencer.
  always_comb begin
    aux_len = '0;
    if (dec_pass_o) begin
      aux_len = 17'(job_i.aux_len0);
    end else if (!cont && ((op_hash && is_cshake) || dec_kmac_o)) begin
      aux_len = 17'(job_i.aux_len0) + 17'(job_i.aux_len1);
    end
  end
  assign dec_plain_o = op_hash && is_cshake && (aux_len == '0);

  // Output length: 0 (never sent by the dispatcher) reads as the default; fixed-output modes
  // never output more than their digest.
  assign digest_len = LEN_W'(alg_digest_bytes(job_i.alg));
  // SAMPLE squeezes until the sampler has N coefficients: the XOF length is unbounded here.
  assign dec_out_len_o = op_sample ? '1 :
      ((job_i.out_len == '0) || (!xof_alg && (job_i.out_len > digest_len))) ?
      digest_len : job_i.out_len;
  // KMAC without the xof flag has nothing to continue: only KMACXOF saves its squeeze state.
  assign dec_save_sqz_o = xof_alg && cont && (sqz || job_i.flags.last) &&
      (!dec_kmac_o || job_i.flags.xof);

  // -----------------------------------------------------------------------------------------
  // Descriptors started in the accept cycle
  // -----------------------------------------------------------------------------------------
  // A squeeze part reads no data and frames nothing. A MAC part starts its padding once the
  // key store has answered (the key length frames the prefix); a CHAIN or TREE job per pass.
  assign dec_seq_start_o = dec_supported_o && !sqz;
  assign dec_pad_start_o = dec_supported_o && !sqz && (op_hash || op_sample);

  always_comb begin
    dec_seq_job_o          = '0;
    dec_seq_job_o.job_id   = job_i.job_id;
    dec_seq_job_o.aux_addr = job_i.aux_addr;
    dec_seq_job_o.aux_len  = aux_len;
    dec_seq_job_o.src_addr = job_i.src_addr;
    dec_seq_job_o.src_len  = dec_pass_o ? '0 : job_i.src_len;
    dec_seq_job_o.to_cts   = dec_pass_o;
  end

  always_comb begin
    dec_pad_job_o              = '0;
    dec_pad_job_o.alg          = job_i.alg;
    dec_pad_job_o.xof_plain    = dec_plain_o;
    dec_pad_job_o.src_empty    = (job_i.src_len == '0);
    dec_pad_job_o.resume       = cont;
    dec_pad_job_o.part         = dec_part_o;
    dec_pad_job_o.pfx.enable   = op_hash && is_cshake && (aux_len != '0);
    dec_pad_job_o.pfx.enc_rate = 1'b1;
    dec_pad_job_o.pfx.enc0     = 1'b1;
    dec_pad_job_o.pfx.enc1     = 1'b1;
    dec_pad_job_o.pfx.len0     = job_i.aux_len0;
    dec_pad_job_o.pfx.len1     = job_i.aux_len1;
    dec_pad_job_o.pfx.src      = PFX_SRC_AUX;
  end

  always_comb begin
    dec_cts_job_o              = '0;
    dec_cts_job_o.job_id       = job_i.job_id;
    dec_cts_job_o.op           = job_i.op;
    dec_cts_job_o.alg          = job_i.alg;
    dec_cts_job_o.tmpl_len     = job_i.aux_len0;
    dec_cts_job_o.params       = job_i.params;
    dec_cts_job_o.src_addr     = job_i.src_addr;
    dec_cts_job_o.out_len      = dec_out_len_o;
    dec_cts_job_o.digest_bytes = alg_digest_bytes(job_i.alg);
    dec_cts_job_o.block_bytes  = alg_block_bytes(job_i.alg);
  end

endmodule
