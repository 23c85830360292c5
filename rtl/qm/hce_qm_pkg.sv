// hce_qm_pkg: queue-manager internal types and the DESC_INVALID detail codes.
// Function : the detail code written with ST_DESC_INVALID (the first failing check in the order
//            below), the launch-pipeline side information and the decoded entry that the
//            launch stage holds until it leaves on the job or the direct-completion port.
// Latency  : none (definitions only).
// Handshake: none.
package hce_qm_pkg;

  import hce_pkg::*;

  // Detail codes of ST_DESC_INVALID, in check order (the lowest failing code is reported).
  typedef enum logic [15:0] {
    QM_DET_NONE          = 16'd0,
    QM_DET_RSVD_BYTE3    = 16'd1,   // byte 3 not zero
    QM_DET_RSVD_BYTES6_7 = 16'd2,   // bytes 6-7 not zero
    QM_DET_RSVD_FLAGS    = 16'd3,   // byte 2 bits 7:6 not zero
    QM_DET_RSVD_ALG      = 16'd4,   // byte 1 bits 7:4 not zero
    QM_DET_OP            = 16'd5,   // unknown operation
    QM_DET_ALG           = 16'd6,   // unknown algorithm (6 or 7)
    QM_DET_ALG_FOR_OP    = 16'd7,   // algorithm not allowed for the operation
    QM_DET_FLAGS         = 16'd8,   // illegal flag combination
    QM_DET_CTX_SLOT      = 16'd9,   // context slot >= NUM_CONTEXTS where a context is used
    QM_DET_KEY_SLOT      = 16'd10,  // key slot >= NUM_KEYS for HMAC or KMAC
    QM_DET_OUT_LEN       = 16'd11,  // out_len above the digest size of a fixed-output mode
    QM_DET_ADDR          = 16'd12,  // source, destination or auxiliary address >= 2^ADDR_W
    QM_DET_PARAMS_SET    = 16'd13,  // parameter bytes 48-63 not zero for HASH, HMAC, KMAC
    QM_DET_PARAMS        = 16'd14,  // CHAIN or TREE parameters, lengths or template out of range
    QM_DET_AUX_LEN       = 16'd15   // KMAC with aux_len0 not zero (S is aux_len1 bytes)
  } hce_qm_detail_e;

  // Side information of a granted descriptor, carried beside the buffer read.
  typedef struct packed {
    logic [QID_W-1:0] queue;
    logic [15:0]      sq_idx;
    logic             aborted;   // the queue was aborting at the grant: complete ABORTED
    logic [1:0]       resp;      // first non-OKAY RRESP of the descriptor's beats, else OKAY
    logic [15:0]      buf_addr;  // descriptor-buffer slot, reported with DESC_ECC
  } hce_qm_meta_t;

  // Decoded descriptor waiting for the job port (is_job) or the direct-completion port.
  typedef struct packed {
    logic             is_job;
    logic             counted;  // granted while the queue was not aborting
    logic [QID_W-1:0] queue;
    logic [15:0]      sq_idx;
    hce_status_e      status;
    logic [15:0]      detail;
    logic [LEN_W-1:0] out_len;  // resolved output length (0 -> the digest size)
    hce_desc_t        desc;
    hce_job_vfy_t     vfy;      // recomputation: vfy bit and placement stamp (VERIFY)
    // Inline path (INLINE_EN): a job of the inline unit, not a descriptor of a queue
    logic             inl;      // inline job: no queue state moves when it leaves
    logic [4:0]       pkt;      // its packet-table index
  } hce_qm_entry_t;

endpackage
