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

  // Padding job: written into the padding unit's lane registers by a start pulse.
  typedef struct packed {
    hce_alg_e        alg;
    logic            xof_plain;  // cSHAKE with empty N and S: SHAKE suffix 0x1F
    logic            src_empty;  // no message bytes follow the prefix
    logic            resume;     // keep the byte count, partial block and suffix (session)
    logic            part;       // non-final part: absorb whole blocks, no padding
    hce_pfx_recipe_t pfx;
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
    hce_op_e               op;
    logic                  sqz;      // save: squeeze-phase state; restore: phase expected
    logic [7:0]            sqz_pos;  // save, squeeze phase: bytes of the block output
    logic                  plain;    // save: cSHAKE with empty N and S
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
  } hce_seq_job_t;

endpackage
