// hce_inline_pkg: types and encodings of the AXI4-Stream inline path (hce_inline).
// Function : stream profile fields, the packet-table snapshot, the job offer, the hash-read
//            command, the output TUSER and the error-log record of the inline unit; the profile
//            checks and the digest-slot size.
// Latency  : none (definitions only).
// Handshake: the channels typed here are valid/ready as in hce_pkg.
package hce_inline_pkg;
  import hce_pkg::*;

  localparam int unsigned INL_PROFILES = 16;  // stream profiles, selected by TID
  localparam int unsigned INL_TID_W = 4;  // TID width of both stream ports
  localparam int unsigned INL_OUT_MAX = 256;  // APPEND output length limit in bytes
  localparam int unsigned INL_OUT_LEN_W = 16;  // profile output length field

  typedef enum logic {
    INL_APPEND = 1'b0,  // packet leaves after its digest, digest appended as trailing beats
    INL_RECORD = 1'b1   // packet leaves cut-through, digest and record written to memory
  } hce_inl_mode_e;

  typedef enum logic [1:0] {
    INL_OP_HASH = 2'd0,
    INL_OP_HMAC = 2'd1,
    INL_OP_KMAC = 2'd2
  } hce_inl_op_e;  // 2'd3 reserved: the profile is unknown

  // One stream profile as the inline unit uses it (CSR fields of PRF_CTRL, PRF_OUT_LEN and
  // PRF_MAX_LEN; the string pointer and the digest ring are used by the job path).
  typedef struct packed {
    logic                     enable;
    hce_inl_mode_e            mode;
    hce_inl_op_e              op;
    logic [3:0]               alg;       // hce_alg_e encoding; other values: unknown profile
    logic [QID_W-1:0]         queue;     // bound queue
    logic [KEY_ID_W-1:0]      key_slot;  // HMAC, KMAC
    logic [7:0]               weight;    // WRR weight of the profile's jobs (0 reads as 1)
    logic [INL_OUT_LEN_W-1:0] out_len;   // output bytes, 0: the algorithm's default
    logic [LEN_W-1:0]         max_len;   // maximum packet length in hashed bytes
  } hce_inl_prof_t;

  // Profile snapshot of a packet, taken on its first beat.
  typedef struct packed {
    hce_inl_mode_e            mode;
    hce_inl_op_e              op;
    hce_alg_e                 alg;
    logic [QID_W-1:0]         queue;
    logic [KEY_ID_W-1:0]      key_slot;
    logic [7:0]               weight;
    logic [INL_OUT_LEN_W-1:0] out_len;   // resolved: never 0
  } hce_inl_snap_t;

  // Job offer: packet table -> job arbitration. len_open: the job started before TLAST; its
  // read stream ends at the packet's last hashed byte (streaming-last rule) and src_len is the
  // profile's maximum packet length.
  typedef struct packed {
    logic [4:0]           pkt;       // packet-table index
    logic [INL_TID_W-1:0] tid;
    hce_inl_snap_t        snap;
    logic                 len_open;
    logic [LEN_W-1:0]     len;       // hashed bytes (len_open: the maximum packet length)
  } hce_inl_job_t;

  // Hash-read command: the source segment of an inline job, on one read stream.
  typedef struct packed {
    logic [STREAM_W-1:0] stream;  // {core, lane}
    logic [4:0]          pkt;     // packet-table index
  } hce_inl_rd_cmd_t;

  // Output TUSER: the status is non-zero only on the beat with TLAST.
  typedef struct packed {
    logic        poison;  // the beat's buffer word had an uncorrectable error
    hce_status_e status;  // packet status, on the TLAST beat
    logic        dgst;    // appended digest beat
  } hce_inline_tuser_t;
  localparam int unsigned INL_TUSER_W = $bits(hce_inline_tuser_t);

  // Error-log record of a stream error or of a packet that left with a non-OK status.
  typedef struct packed {
    hce_status_e          status;
    logic [INL_TID_W-1:0] tid;
    logic [QID_W-1:0]     queue;   // bound queue of the profile (0 for STREAM_TID)
    logic [15:0]          index;   // packets received before this one, wrapping
  } hce_inl_err_t;

  // A profile is known when the build runs its operation and algorithm and the output length
  // fits an APPEND digest slot (a RECORD output goes to memory; its limit is the slot size).
  // Output length of a profile: out_len, or the algorithm's default when it is 0.
  function automatic logic [INL_OUT_LEN_W-1:0] inl_out_len(logic [3:0] alg,
                                                           logic [INL_OUT_LEN_W-1:0] out_len);
    return (out_len == '0) ? INL_OUT_LEN_W'(alg_digest_bytes(hce_alg_e'(alg))) : out_len;
  endfunction

  function automatic logic inl_prof_known(hce_inl_op_e op, logic [3:0] alg, hce_inl_mode_e mode,
                                          logic [INL_OUT_LEN_W-1:0] out_len_field);
    logic ok;
    logic [INL_OUT_LEN_W-1:0] out_len;
    ok = alg_valid(alg);
    out_len = inl_out_len(alg, out_len_field);
    case (op)
      INL_OP_HASH: ok = ok;
      INL_OP_HMAC: ok = ok && !alg_is_keccak(hce_alg_e'(alg));
      INL_OP_KMAC: ok = ok && ((alg == ALG_CSHAKE128) || (alg == ALG_CSHAKE256));
      default:     ok = 1'b0;
    endcase
    // Fixed-output modes take at most their digest length.
    if (!alg_is_xof(
            hce_alg_e'(alg)
        ) && (out_len > INL_OUT_LEN_W'(alg_digest_bytes(
            hce_alg_e'(alg)
        )))) begin
      ok = 1'b0;
    end
    if ((mode == INL_APPEND) && (out_len > INL_OUT_LEN_W'(INL_OUT_MAX))) begin
      ok = 1'b0;
    end
    return ok;
  endfunction

endpackage
