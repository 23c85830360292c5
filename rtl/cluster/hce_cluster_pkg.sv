// hce_cluster_pkg: payloads between the units of one core cluster (sequencer, padding unit,
// cluster controller). Shared types of the whole engine stay in hce_pkg.
// Function : types of the sequencer-to-padding word stream, the key-store prefix port, the
//            padding job descriptor (prefix recipe) and the sequencer job descriptor.
// Latency  : none (definitions only).
// Handshake: the word streams are valid/ready; the job descriptors travel with a start pulse.
package hce_cluster_pkg;

  import hce_pkg::*;

  // One 64-bit word of a byte stream, bytes packed from byte 0 (bits 7:0).
  typedef struct packed {
    logic [WORD_W-1:0] data;    // byte 0 in bits 7:0; bytes at and above nbytes are zero
    logic [3:0]        nbytes;  // 1..8 valid bytes; 8 on every word but a segment's last
    logic              last;    // last word of a read segment (auxiliary or source)
  } hce_byte_word_t;

  // Key-store prefix word: a byte-stream word tagged with the lane that asked for the key.
  typedef struct packed {
    logic [LANE_ID_W-1:0] lane;
    hce_byte_word_t       word;
  } hce_key_word_t;

  // Source of the strings of a prefix.
  typedef enum logic {
    PFX_SRC_AUX = 1'b0,  // auxiliary read of the sequencer (cSHAKE N || S)
    PFX_SRC_KEY = 1'b1   // key-store port (HMAC key blocks, KMAC key block)
  } hce_pfx_src_e;

  // Prefix recipe: the bytes the padding unit writes before the message, as
  //   [left_encode(rate)] [left_encode(8*len0)] (string0 ^ xor) [left_encode(8*len1)]
  //   (string1 ^ xor), then fill bytes up to the block (rate) boundary.
  // cSHAKE : enc_rate, enc0, enc1, strings from AUX, xor 00, fill 00
  //          = bytepad(encode_string(N) || encode_string(S), rate).
  // KMAC   : enc_rate, enc0, string0 = key from KEY, len1 = 0, xor 00, fill 00
  //          = bytepad(encode_string(K), rate).
  // HMAC   : no encodings, string0 = key from KEY, xor 36/5C, fill 36/5C = K ^ ipad / K ^ opad.
  typedef struct packed {
    logic         enable;     // a prefix precedes the message
    logic         enc_rate;   // left_encode(rate in bytes) first
    logic         enc0;       // left_encode(8 * len0) before string 0
    logic         enc1;       // left_encode(8 * len1) before string 1
    logic [15:0]  len0;       // string 0 bytes
    logic [15:0]  len1;       // string 1 bytes
    hce_pfx_src_e src;        // where the string bytes come from
    logic [7:0]   xor_byte;   // XORed into every string byte
    logic [7:0]   fill_byte;  // fill up to the block boundary
  } hce_pfx_recipe_t;

  // MAC framing of a padding job (the key bytes come from the key port, key_len of them).
  typedef enum logic [1:0] {
    PAD_MAC_NONE = 2'd0,
    PAD_MAC_IPAD = 2'd1,  // HMAC inner pass: (K || 0..) xor 0x36.., one block, then the message
    PAD_MAC_OPAD = 2'd2,  // HMAC outer pass: (K || 0..) xor 0x5C.., one block, then the message
    PAD_MAC_KMAC = 2'd3   // KMAC: bytepad(encode_string("KMAC") || encode_string(S), rate),
                          // S = the auxiliary segment (aux_len1 bytes), then
                          // bytepad(encode_string(K), rate), then the message
  } hce_pad_mac_e;

  // Padding job: written into the padding unit's lane registers by a start pulse.
  typedef struct packed {
    hce_alg_e               alg;
    logic                   xof_plain;  // cSHAKE with empty N and S: SHAKE suffix 0x1F
    logic                   src_empty;  // no message bytes follow the prefix
    logic                   resume;     // keep the byte count, partial block and suffix (session)
    logic                   part;       // non-final part: absorb whole blocks, no padding
    hce_pfx_recipe_t        pfx;        // cSHAKE prefix (with mac = PAD_MAC_NONE)
    hce_pad_mac_e           mac;        // HMAC or KMAC prefix of this pass (first part only)
    logic [KEY_BYTES_W-1:0] key_len;    // mac: key bytes on the key port
    logic [15:0]            s_len;      // PAD_MAC_KMAC: customization string bytes
    logic                   kmac_tail;  // final KMAC part: right_encode(kmac_l) after the
                                        // message, then the cSHAKE padding (suffix 0x04)
    logic [LEN_W+2:0]       kmac_l;     // L in bits (8 * out_len; 0 for KMACXOF)
    logic                   rebase;     // start from the lane's base byte count (the count of
                                        // its last PAD_RS_CNT restore), empty partial block:
                                        // a CHAIN or TREE pass after the first (midstate store)
  } hce_pad_job_t;

  // Restore write of the save/restore engine into one padding lane.
  typedef enum logic [1:0] {
    PAD_RS_CNT_LO = 2'd0,  // byte count bits 63:0
    PAD_RS_CNT_HI = 2'd1,  // byte count bits 127:64
    PAD_RS_WORD   = 2'd2,  // pad word widx (message order) through stage 2 into the buffer
    PAD_RS_TAIL   = 2'd3   // word index, packer bytes and cSHAKE suffix
  } hce_pad_rs_kind_e;

  typedef struct packed {
    logic [LANE_ID_W-1:0] lane;
    hce_pad_rs_kind_e     kind;
    logic [4:0]           widx;    // WORD: pad word index; TAIL: the lane's next word index
    logic [2:0]           nbytes;  // TAIL: bytes in the packer
    logic                 plain;   // TAIL: cSHAKE with empty N and S (suffix 0x1F)
    logic [WORD_W-1:0]    data;
  } hce_pad_rs_t;

  // Session state of one padding lane, read by the save/restore engine.
  typedef struct packed {
    logic [127:0] cnt;     // byte count
    logic [4:0]   widx;    // pad words of the partial block in the buffer
    logic [2:0]   hold_n;  // bytes in the packer
    logic [55:0]  hold;    // packer bytes, byte 0 in bits 7:0, zero above hold_n
  } hce_pad_sess_t;

  // Save or restore request of one lane to the save/restore engine (stable while requested).
  typedef struct packed {
    logic [CTX_SLOT_W-1:0] slot;
    hce_alg_e              alg;
    hce_op_e               op;        // restore: op expected (OP_HASH for a midstate)
    logic                  sqz;       // save: squeeze-phase state; restore: phase expected
    logic [7:0]            sqz_pos;   // save, squeeze phase: bytes of the block output
    logic                  plain;     // save: cSHAKE with empty N and S
    logic                  mid;       // restore of a CHAIN/TREE midstate: part_bytes must be 0
                                      // (else CTX_RES_INVALID); the state words are also
                                      // written into the core's midstate store (st_wr_mid)
    logic [7:0]            key_slot;  // save: metadata key_slot; restore (MAC): expected
    logic [7:0]            key_gen;   // save: metadata key_gen; restore (MAC): expected
    logic                  key_chk;   // restore: compare key_slot and key_gen (HMAC, KMAC)
  } hce_ctx_lane_req_t;

  // Result of a save or restore (with the done pulse).
  typedef enum logic [1:0] {
    CTX_RES_OK      = 2'd0,
    CTX_RES_INVALID = 2'd1,  // restore: slot not valid, alg/op/phase mismatch
    CTX_RES_ECC     = 2'd2,  // restore: uncorrectable word
    CTX_RES_KILLED  = 2'd3   // save: the lane was killed before the first write
  } hce_ctx_res_e;

  // Sequencer job: the read segments of one lane.
  typedef struct packed {
    logic [JOB_ID_W-1:0] job_id;
    logic [ADDR_W-1:0]   aux_addr;
    logic [16:0]         aux_len;   // aux_len0 + aux_len1; 0 = no auxiliary read
    logic [ADDR_W-1:0]   src_addr;
    logic [LEN_W-1:0]    src_len;   // 0 = no source read
    logic                to_cts;    // CHAIN, TREE: every word goes to the chain and tree
                                    // sequencer (seq_cts_*), none to the padding unit
  } hce_seq_job_t;

  // Read command of the tree sequencer, issued through the lane's sequencer (leaf reads and
  // spill fills); the sequencer adds the stream and job id. Its beats come back on the lane's
  // word stream to the tree sequencer in command order, after those of earlier commands.
  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [LEN_W-1:0]  len;        // bytes, 1..64
    logic              spill;      // fill from the scratch buffer (see hce_rd_cmd_t)
    logic [7:0]        spill_seq;
  } hce_cts_rd_t;

  // ---------------------------------------------------------------------------------------------
  // Chain and tree sequencer (hce_cts_chain for CHAIN and the HMAC outer message, hce_cts_tree
  // for TREE) <-> cluster controller, one set per lane.
  // ---------------------------------------------------------------------------------------------
  // Job of the sequencer, with the start pulse in the controller's accept cycle.
  typedef struct packed {
    logic                mid_kept;      // CHAIN: the core's midstate store holds the slot's
                                        // midstate (pass 0 is PASS_INIT_MID, no restore); first
                                        // field, so the other fields keep their bit positions
    logic [JOB_ID_W-1:0] job_id;
    hce_op_e             op;            // OP_CHAIN, OP_TREE, or OP_HMAC (outer-pass message)
    hce_alg_e            alg;
    logic [15:0]         tmpl_len;      // CHAIN, TREE: template bytes (aux_len0)
    logic [127:0]        params;        // hce_chain_params_t / hce_tree_params_t
    logic [ADDR_W-1:0]   src_addr;      // TREE: leaves
    logic [LEN_W-1:0]    out_len;       // resolved output length of the job
    logic [7:0]          digest_bytes;  // alg_digest_bytes(alg)
    logic [7:0]          block_bytes;   // alg_block_bytes(alg)
  } hce_cts_job_t;

  // How a pass starts.
  typedef enum logic [1:0] {
    PASS_INIT_IV      = 2'd0,  // CORE_INIT, byte count 0 (HMAC outer pass)
    PASS_INIT_RESTORE = 2'd1,  // CORE_INIT, restore of the midstate context (mid = 1)
    PASS_INIT_MID     = 2'd2   // CORE_INIT with mid = 1 and a rebase padding start
  } hce_pass_init_e;

  // One pass (a chain step or a tree node): sequencer -> controller, valid/ready. The
  // controller starts the pass when it takes the descriptor: CORE_INIT (and the restore), the
  // padding start with the sequencer's message (msg_len bytes on cts_pad_*), the final block,
  // then one DIGEST: a non-final pass squeezes fb_bytes bytes to the sequencer (fb = 1), the
  // final pass outputs the job's out_len bytes as DATA words. The sequencer may offer the
  // next pass descriptor once the previous pass's message has been sent; the controller takes
  // it only after that pass's DIGEST has been granted, so its feedback words may still be
  // arriving: the sequencer holds back every message word that depends on them (and holds
  // pass_valid low until it has what it needs to offer).
  // SHA-224/256 CHAIN (direct feedback): the block-buffer image of step 0 stays in the lane's
  // half of the core's block buffer; a pass with bb_patch has no message and no padding start:
  // its CORE_INIT (mid) patches the image from the lane's H (the previous step's digest) and
  // the counter (hce_bb_patch_t), then one CORE_BLOCK. A pass with bb_fb has no DIGEST: its
  // digest stays in H for the next pass's patch.
  typedef struct packed {
    logic           bb_patch;  // message = the block-buffer image patched by CORE_INIT
    logic           bb_fb;     // non-final pass whose feedback the next CORE_INIT patches
    hce_pass_init_e init;
    logic           last;      // final pass: output out_len bytes, then the job ends
    logic [7:0]     fb_bytes;  // non-final pass: bytes squeezed back (1..64)
    logic [15:0]    msg_len;   // message bytes of the pass (>= 1)
  } hce_cts_pass_t;

  // Idle cycles (both lanes idle, no job offered) after which a kept CHAIN midstate is
  // released and zeroed (hce_cluster_midtag): the job that kept it had no successor.
  localparam int unsigned MID_RELEASE_IDLE = 256;

  // Lane state of the cluster's lane control (hce_cluster_state): one per lane, one pass at a
  // time.
  typedef enum logic [2:0] {
    LS_IDLE   = 3'd0,
    LS_START  = 3'd1,  // wait for the key answer, then start the padding (MAC, HMAC outer)
    LS_PASS   = 3'd2,  // CHAIN/TREE: wait for the next pass descriptor
    LS_ABSORB = 3'd3,  // INIT, restore, then blocks until the final (or the part's last) one
    LS_OUTPUT = 3'd4,  // DIGEST / PERMUTE per output chunk, or the pass's feedback DIGEST
    LS_SAVE   = 3'd5,  // save of the session context
    LS_CLEAR  = 3'd6,  // CORE_CLEAR of the lane
    LS_STATUS = 3'd7   // wait for the squeeze, sequencers and key port, then the status word
  } hce_lane_state_e;

  // Flags of a lane's job beside its state (hce_cluster_state -> hce_cluster_ctrl).
  typedef struct packed {
    logic init_done;     // the pass's CORE_INIT is granted (or the lane is resident)
    logic dirty;         // the job wrote the lane's halves: clear after a kill
    logic rst_done;      // restore complete (or none needed)
    logic need_permute;  // the next output chunk starts with CORE_PERMUTE
    logic kill;          // the job is killed
    logic saved;         // the job's context is saved: the job completes
    logic key_wait;      // the key store's answer is due
    logic done;          // one-leaf TREE: the chain and tree sequencer sent the root
    logic bbp;           // the pass's block is the core's patched image (no padding)
    logic bbfb;          // the pass's feedback stays in H for the next pass's patch
    logic outer;         // HMAC: the lane starts the outer pass
    logic tpair;         // the lane runs a paired tree (owner or partner)
    logic partner;       // lane 1 of a paired tree: no status word of its own
    logic res_bad;       // resident job on a kept context that does not match
    logic cm_valid;      // the lane's kept context is valid
  } hce_lane_flags_t;

  // Grouped ports of the cluster controller (hce_cluster_lanes: lane control, command issue,
  // save/restore engine) towards the key-store port, the core and the chain and tree
  // sequencers' errors. Each struct has one driver, so no unit sees a path through another
  // unit's fields.
  // Key-store port requests (hce_cluster_lanes -> hce_cluster_key): levels and pulses.
  typedef struct packed {
    logic [LANES-1:0]    acquire;  // ACQUIRE of the lane's job (pulse)
    logic [KEY_ID_W-1:0] slot;     // ... its key slot
    hce_op_e             jop;      // ... its operation
    hce_alg_e            alg;      // ... its algorithm
    logic [LANES-1:0]    fetch;    // FETCH: key bytes to the padding unit (pulse)
    logic [LANES-1:0]    free;     // the lane's use of the key is over (pulse)
  } hce_cl_key_req_t;

  // Key-store port answers (hce_cluster_key -> hce_cluster_lanes), registered.
  typedef struct packed {
    logic [LANES-1:0]                  rsp_valid;   // ACQUIRE answer (pulse)
    hce_status_e [LANES-1:0]           rsp_status;  // ... status
    logic [LANES-1:0][KEY_BYTES_W-1:0] rsp_len;     // ... key length
    logic [LANES-1:0][7:0]             rsp_gen;     // ... slot generation
    logic [LANES-1:0]                  zeroized;    // held slot zeroized (kill)
    logic [LANES-1:0]                  ecc;         // key ECC error (kill)
    logic [LANES-1:0]                  idle;        // nothing of the lane outstanding
  } hce_cl_key_ans_t;

  // Core parity and midstate reports (hce_core -> hce_cluster_lanes), registered levels.
  typedef struct packed {
    logic [LANES-1:0]                  par_err;    // state-bank parity error
    logic [LANES-1:0][1:0]             par_grp;    // ... halves in error
    logic [LANES-1:0][STATE_IDX_W-1:0] par_lane;   // ... state-bank lane
    logic [LANES-1:0]                  par_multi;  // ... two or more groups
    logic [LANES-1:0]                  mid_bad;    // midstate parity error
    logic [LANES-1:0]                  mid_multi;  // ... two or more groups
    logic [LANES-1:0][1:0]             mid_grp;    // ... halves in error
    logic [LANES-1:0][STATE_IDX_W-1:0] mid_word;   // ... midstate word
  } hce_cl_core_rpt_t;

  // Core save/restore port (hce_cluster_ctx -> hce_core): reads registered in the core.
  typedef struct packed {
    logic                   rd_en;    // state or block-buffer read
    logic [STATE_IDX_W-1:0] rd_idx;   // ... word
    logic                   rd_bb;    // ... from the block buffer
    logic [LANE_ID_W-1:0]   rd_half;  // ... half of a SHA-224/256 lane
    logic [1:0]             chk;      // parity check of the state (save)
    logic                   wr_en;    // restore write
    logic                   wr_mid;   // ... also into the midstate store
    logic [STATE_IDX_W-1:0] wr_idx;   // ... word
    logic [LANES-1:0]       wr_half;  // ... halves
    logic [WORD_W-1:0]      wr_data;  // ... data
  } hce_cl_st_port_t;

  // Errors of the chain and tree sequencers and the entropy time-out per lane
  // (hce_cluster_msk -> hce_cluster_lanes): a pulse ends the lane's job with err_status.
  typedef struct packed {
    logic [LANES-1:0]        err;         // the job ends with err_status
    hce_status_e [LANES-1:0] err_status;  // ... status
    logic [LANES-1:0][15:0]  err_detail;  // ... detail
  } hce_cl_cts_err_t;

endpackage
