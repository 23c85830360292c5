// hce_pkg: shared widths, encodings and packed structs of Abacus-HCE.
// Function : one package for every unit; the in-memory layouts (descriptor, completion record),
//            the status codes, the AXI ID map, the register offsets and the payloads of every
//            valid/ready channel between units.
// Latency  : none (definitions only).
// Handshake: every channel typed here is valid/ready; the transfer happens on valid && ready;
//            the sender holds valid and the payload stable until the transfer.
// Wide data vectors whose width is a top-level parameter (AXI data) travel beside these
// structs as separate ports; the structs carry only fixed-width fields.
package hce_pkg;

  // ---------------------------------------------------------------------------------------------
  // Fixed widths and architectural limits
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned ADDR_W = 48;  // AXI address width; descriptor addresses above must be 0
  localparam int unsigned AXI_ID_W = 6;  // fixed by the requirements
  localparam int unsigned AXI_LEN_W = 8;  // AXI4 AxLEN
  localparam int unsigned LEN_W = 32;  // byte lengths in descriptors
  localparam int unsigned TAG_W = 32;  // software tag
  localparam int unsigned WORD_W = 64;  // state-bank lane, padding and output word
  localparam int unsigned WORD_BYTES = WORD_W / 8;
  localparam int unsigned STATE_WORDS = 25;  // Keccak lanes / SHA-2 R0-R24
  localparam int unsigned BLK_WORDS = 21;  // block buffer: the SHAKE128 rate in 64-bit words
  localparam int unsigned KEY_W = 512;  // key material, one SHA-512 block
  localparam int unsigned KEY_BYTES_W = 7;  // key length 0..64 bytes
  localparam int unsigned DESC_BYTES = 64;
  localparam int unsigned DESC_W = DESC_BYTES * 8;
  localparam int unsigned CPL_BYTES = 16;
  localparam int unsigned CPL_W = CPL_BYTES * 8;

  localparam int unsigned MAX_CORES = 4;
  localparam int unsigned MAX_QUEUES = 8;
  localparam int unsigned MAX_CONTEXTS = 64;
  localparam int unsigned MAX_KEYS = 16;
  localparam int unsigned MAX_WINDOW = 16;  // DISPATCH_WINDOW upper bound
  localparam int unsigned MAX_RD_OUTSTANDING = 16;
  localparam int unsigned MAX_WR_OUTSTANDING = 8;
  localparam int unsigned LANES = 2;  // lanes per core (upper and lower 32-bit halves)

  localparam int unsigned CORE_ID_W = $clog2(MAX_CORES);  // 2
  localparam int unsigned LANE_ID_W = $clog2(LANES);  // 1
  localparam int unsigned STREAM_W = CORE_ID_W + LANE_ID_W;  // read stream = {core, lane}
  localparam int unsigned QID_W = $clog2(MAX_QUEUES);  // 3
  localparam int unsigned JOB_ID_W = $clog2(MAX_WINDOW);  // 4
  localparam int unsigned CTX_ID_W = 8;  // descriptor field width; valid ids < NUM_CONTEXTS
  localparam int unsigned KEY_ID_W = 8;  // descriptor field width; valid ids < NUM_KEYS
  localparam int unsigned RING_LOG2_MIN = 2;  // 4 entries
  localparam int unsigned RING_LOG2_MAX = 12;  // 4096 entries
  localparam int unsigned RING_IDX_W = RING_LOG2_MAX;  // ring index width (SQ and CQ)
  localparam int unsigned CHAIN_STEPS_MAX = 255;
  localparam int unsigned TREE_LEAVES_MAX = 4096;
  // A SHA-224/256 TREE job of at least this many leaves runs on both lanes of its core (the
  // dispatcher gives it a whole core); a smaller one runs on lane 0 beside another job.
  localparam int unsigned TREE_PAIR_LEAVES = 8;

  // ---------------------------------------------------------------------------------------------
  // Operations, algorithms and flags (descriptor byte 0, 1, 2)
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [7:0] {
    OP_HASH   = 8'd0,  // SHA-2, SHA-3, SHAKE, cSHAKE over the source buffer
    OP_HMAC   = 8'd1,  // HMAC over a SHA-2 algorithm, key from a key slot
    OP_KMAC   = 8'd2,  // KMAC128/256 (alg CSHAKE128/256), key from a key slot
    OP_CHAIN  = 8'd3,  // iterated hash over a patched one-block template
    OP_TREE   = 8'd4,  // pairwise reduction of leaves to a root
    OP_SAMPLE = 8'd5   // rejection sampling of SHAKE output into coefficients below a modulus
                       // (DESC_INVALID in a build without FEAT_SAMPLE)
  } hce_op_e;

  // bit 3 set: Keccak family. SHA-2 algorithms 0-5, Keccak algorithms 8-15.
  typedef enum logic [3:0] {
    ALG_SHA224     = 4'd0,
    ALG_SHA256     = 4'd1,
    ALG_SHA384     = 4'd2,
    ALG_SHA512     = 4'd3,
    ALG_SHA512_224 = 4'd4,
    ALG_SHA512_256 = 4'd5,
    ALG_SHA3_224   = 4'd8,
    ALG_SHA3_256   = 4'd9,
    ALG_SHA3_384   = 4'd10,
    ALG_SHA3_512   = 4'd11,
    ALG_SHAKE128   = 4'd12,
    ALG_SHAKE256   = 4'd13,
    ALG_CSHAKE128  = 4'd14,
    ALG_CSHAKE256  = 4'd15
  } hce_alg_e;

  // Descriptor flags, byte 2 bits 5:0 (bits 7:6 are the verify and masked flags of the
  // descriptor, which are zero while their build options are off).
  typedef struct packed {
    logic xof;      // KMAC: KMACXOF (right_encode(0)); must be 0 for other operations
    logic irq;      // raise the CQ interrupt after this job's completion record
    logic fence;    // start only after every earlier job of the queue has completed
    logic squeeze;  // continue XOF output from a saved context (no absorb)
    logic last;     // last part of a session: pad, finish and output
    logic first;    // first part of a session: initialize the state
  } hce_flags_t;  // 6 bits

  // ---------------------------------------------------------------------------------------------
  // Descriptor: 64 bytes, little-endian; field order below is from byte 63 down to byte 0 so that
  // byte 0 sits in bits 7:0 of the packed vector (AXI byte lane order).
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic [127:0] params;    // bytes 48-63: CHAIN or TREE parameters, else must be zero
    logic [15:0]  aux_len1;  // bytes 46-47: customization string S length (cSHAKE, KMAC)
    logic [15:0]  aux_len0;  // bytes 44-45: function name N length (cSHAKE) / template length
    logic [31:0]  src_len;   // bytes 40-43: source length in bytes
    logic [63:0]  aux_addr;  // bytes 32-39: auxiliary buffer (N || S, template, ...)
    logic [63:0]  dst_addr;  // bytes 24-31: destination buffer
    logic [63:0]  src_addr;  // bytes 16-23: source buffer
    logic [31:0]  out_len;   // bytes 12-15: output length in bytes; 0 selects the default
    logic [31:0]  tag;       // bytes 8-11: returned in the completion record
    logic [15:0]  rsvd1;     // bytes 6-7: reserved, zero
    logic [7:0]   key_slot;  // byte 5: key slot (HMAC, KMAC)
    logic [7:0]   ctx_slot;  // byte 4: context slot (sessions, CHAIN and TREE midstates)
    logic [7:0]   rsvd0;     // byte 3: reserved, zero
    logic         verify;    // byte 2 bit 7: recompute on a second core (next release);
                             // must be zero in a build without FEAT_VERIFY
    logic         masked;    // byte 2 bit 6: masked Keccak datapath (next release); must
                             // be zero in a build without FEAT_MASKED
    hce_flags_t   flags;     // byte 2 bits 5:0
    logic [3:0]   alg_rsvd;  // byte 1 bits 7:4: reserved, zero
    hce_alg_e     alg;       // byte 1 bits 3:0
    hce_op_e      op;        // byte 0
  } hce_desc_t;

  // CHAIN parameters (descriptor bytes 48-63), from byte 63 down to byte 48.
  // The cached prefix midstate is the absorb-phase context in ctx_slot (saved by a HASH part
  // with first set and last clear, a whole number of blocks, no partial-block bytes); its byte
  // count is the prefix length that the padding of every step implies.
  typedef struct packed {
    logic [31:0] rsvd_hi;    // bytes 60-63: reserved, zero
    logic [31:0] ctr_start;  // bytes 56-59: counter value of the first step
    logic [15:0] rsvd;       // bytes 54-55: reserved, zero
    logic [7:0]  fb_len;     // byte 53: bytes of the previous output patched per step, >= 1
    logic [7:0]  fb_off;     // byte 52: byte offset of the previous output in the template
    logic [7:0]  ctr_width;  // byte 51: counter width in bytes, 1 to 4, big-endian
    logic [7:0]  ctr_off1;   // byte 50: second counter offset, 8'hFF = unused
    logic [7:0]  ctr_off0;   // byte 49: first counter offset
    logic [7:0]  steps;      // byte 48: number of steps, 1 to 255
  } hce_chain_params_t;

  // TREE parameters (descriptor bytes 48-63), from byte 63 down to byte 48. The leaves are
  // leaf_count * node_len bytes at src_addr; the midstate is the context in ctx_slot (as CHAIN).
  typedef struct packed {
    logic [63:0] scratch_addr;  // bytes 56-63: spill buffer, 64-byte aligned, 64 bytes per entry
    logic [7:0]  stack_limit;   // byte 55: live entries kept on chip, 0 = stack size
    logic [7:0]  node_len;      // byte 54: node (and leaf) length in bytes, 1..digest bytes
    logic [7:0]  index_off;     // byte 53: offset of the 32-bit node index, 8'hFF = unused
    logic [7:0]  height_off;    // byte 52: offset of the 8-bit node height, 8'hFF = unused
    logic [7:0]  child_off;     // byte 51: offset of the two children in the template
    logic [7:0]  rsvd;          // byte 50: reserved, zero
    logic [15:0] leaf_count;    // bytes 48-49: 1 to 4096
  } hce_tree_params_t;

  // SAMPLE parameters (descriptor bytes 48-63), from byte 63 down to byte 48. The seed is the
  // source buffer; alg is ALG_SHAKE128 or ALG_SHAKE256; out_len must equal
  // coef_count * coef_bytes; flags first and last (one-shot); aux lengths zero. Candidates of
  // group_bits bits are taken least significant bit first from the XOF byte stream, masked to
  // width_bits bits, and kept while below modulus. 2-byte coefficients need modulus <= 2^16.
  typedef struct packed {
    logic [55:0] rsvd;        // bytes 57-63: reserved, zero
    logic [7:0]  coef_fmt;    // byte 56: [2:0] coefficient bytes (2 or 4), [5:4] value map
                              // (hce_sample_map_e), other bits reserved, zero
    logic [31:0] modulus;     // bytes 52-55: q, 1 <= q <= 2^width_bits
    logic [7:0]  width_bits;  // byte 51: w, 1 <= w <= group_bits
    logic [7:0]  group_bits;  // byte 50: g, one of 4, 8, 12, 16, 24
    logic [15:0] coef_count;  // bytes 48-49: N, 1 to SAMPLE_COEF_MAX
  } hce_sample_params_t;
  localparam int unsigned SAMPLE_COEF_MAX = 1024;

  // SAMPLE value map (coef_fmt[5:4]): the kept candidate as it is, or the half-byte maps of
  // FIPS 204 RejBoundedPoly (eta - z for eta 4, eta - (z mod 5) for eta 2, by constant table),
  // written as two's-complement coefficients; ETA2 needs g = w = 4, q = 15, ETA4 q = 9.
  typedef enum logic [1:0] {
    SAMPLE_MAP_NONE = 2'd0,
    SAMPLE_MAP_ETA2 = 2'd1,
    SAMPLE_MAP_ETA4 = 2'd2
  } hce_sample_map_e;

  // ---------------------------------------------------------------------------------------------
  // Completion status and record
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [7:0] {
    ST_OK              = 8'h00,
    ST_DESC_INVALID    = 8'h01,  // reserved field set, bad op/alg/flags/slot/length
    ST_DESC_BUS        = 8'h02,  // SLVERR/DECERR on the descriptor read
    ST_DESC_ECC        = 8'h03,  // double-bit error in the descriptor prefetch buffer
    ST_DATA_BUS        = 8'h04,  // SLVERR/DECERR on a source or auxiliary read
    ST_DATA_ECC        = 8'h05,  // double-bit error in the read reorder buffer
    ST_WRITE_BUS       = 8'h06,  // SLVERR/DECERR on an output write
    ST_STACK_ECC       = 8'h07,  // double-bit error in a node stack
    ST_CTX_ECC         = 8'h08,  // double-bit error in a context on restore; slot invalidated
    ST_CTX_INVALID     = 8'h09,  // restore of an empty slot, algorithm or key generation mismatch
    ST_KEY_EMPTY       = 8'h0A,
    ST_KEY_POLICY      = 8'h0B,
    ST_KEY_ZEROIZED    = 8'h0C,
    ST_KEY_ECC         = 8'h0D,
    ST_STATE_PARITY    = 8'h0E,  // state-bank parity in two groups, or again on the retry
    ST_ABORTED         = 8'h0F,  // software abort of the queue
    ST_UNSUPPORTED     = 8'h10,  // valid descriptor for a function this build does not run
    ST_ENTROPY_TIMEOUT = 8'h11,  // masked job waited ENT_TIMEOUT eclk for PRNG seeds (MASKED)
    ST_FAULT           = 8'h12,  // recompute mismatch of a verified job (build option VERIFY)
    ST_PACKET_TOO_LONG = 8'h13,  // inline stream: packet past its maximum or the buffer
    ST_STREAM_TID      = 8'h14,  // inline stream: disabled or unknown TID
    // Engine-internal: the job's lane saw one state-bank parity group on its first attempt and
    // runs again from its start. The STATUS word rewinds the job's output in the write DMA and
    // sends the entry back to the dispatcher's window; it never reaches a completion record.
    ST_RETRY           = 8'h7F
  } hce_status_e;

  // Detail field of an ST_STATE_PARITY (and ST_RETRY) status word.
  localparam int unsigned DET_PAR_GRP_LSB = 0;  // [1:0] 32-bit halves in error
  localparam int unsigned DET_PAR_LANE_LSB = 8;  // [12:8] lowest state-bank lane in error
  localparam int unsigned DET_PAR_SINGLE_BIT = 15;  // one parity group hit in this attempt
  localparam int unsigned DET_PAR_MID_BIT = 14;  // the midstate store, not the state bank
  // Detail field of ST_CTX_ECC and ST_CTX_INVALID: [7:0] the context slot.

  // Completion record: 16 bytes, little-endian, field order from byte 15 down to byte 0.
  typedef struct packed {
    logic [15:0] rsvd;       // bytes 14-15: zero
    logic [15:0] detail;     // bytes 12-13: error detail (field index, RAM address, ...)
    logic [31:0] out_bytes;  // bytes 8-11: output bytes written
    logic [6:0]  rsvd_b7;    // byte 7 bits 7:1: zero
    logic        phase;      // byte 7 bit 0: flips on each pass around the CQ
    hce_status_e status;     // byte 6
    logic [15:0] sq_idx;     // bytes 4-5: SQ index of the descriptor
    logic [31:0] tag;        // bytes 0-3
  } hce_cpl_t;

  // ---------------------------------------------------------------------------------------------
  // AXI ID map (6 bits): [5:4] class, [3:0] index within the class.
  //   reads : class 0 data (index = reorder-buffer slot), class 1 descriptor (index = queue),
  //           class 2 spill read (index = core)
  //   writes: class 0 data (index = write slot), class 1 completion record (index = queue),
  //           class 2 spill write (index = core)
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    IDC_DATA  = 2'd0,
    IDC_DESC  = 2'd1,  // reads: descriptors; writes: completion records
    IDC_SPILL = 2'd2,
    IDC_RSVD  = 2'd3
  } hce_id_class_e;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;

  // Internal AXI address channel (AR or AW) of one client; data travels separately.
  typedef struct packed {
    logic [AXI_ID_W-1:0]  id;
    logic [ADDR_W-1:0]    addr;
    logic [AXI_LEN_W-1:0] len;   // beats - 1
    logic [2:0]           size;  // log2(bytes per beat), always the full data width
  } hce_axi_ax_t;

  // Internal AXI read-response side channel (R) without data.
  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [1:0]          resp;
    logic                last;
  } hce_axi_r_t;

  // Internal AXI write-response channel (B).
  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [1:0]          resp;
  } hce_axi_b_t;

  // ---------------------------------------------------------------------------------------------
  // Job command: queue manager -> job FIFO (aclk -> eclk) -> dispatcher.
  // The completion writer keeps the aclk-side copy (queue, SQ index, tag, destination) indexed
  // by job_id; the engine side gets the whole descriptor for its own fields.
  // ---------------------------------------------------------------------------------------------
  // Recomputation placement (build option VERIFY): VERIFY_CTRL and VERIFY_TIMEOUT as the queue
  // manager stamps them into a job at launch (all zero in a build without the option).
  localparam int unsigned VFY_TMO_W = 24;  // compare time-out in eclk cycles (0 = none)
  localparam int unsigned VFY_TMO_RESET = 'h10000;  // VERIFY_TIMEOUT after reset
  typedef enum logic {
    VFY_DYNAMIC  = 1'b0,  // the copy on any core other than the primary's
    VFY_RESERVED = 1'b1   // the reserved core takes only copies
  } hce_vfy_mode_e;

  typedef struct packed {
    hce_vfy_mode_e        mode;  // VERIFY_CTRL[0]
    logic [CORE_ID_W-1:0] core;  // VERIFY_CTRL[9:8]: the reserved core
    logic [VFY_TMO_W-1:0] tmo;   // VERIFY_TIMEOUT[23:0]
  } hce_vfy_cfg_t;

  typedef struct packed {
    logic         en;   // verified: descriptor flag or the queue's VERIFY policy
    hce_vfy_cfg_t cfg;  // placement at launch (tmo zero for an unverified job)
  } hce_job_vfy_t;

  // Role of a core job of a verified job (NONE for an unverified job and without the option).
  typedef enum logic [1:0] {
    VFY_ROLE_NONE    = 2'd0,
    VFY_ROLE_PRIMARY = 2'd1,  // its output words pass the compare and are written
    VFY_ROLE_COPY    = 2'd2   // on another core; its output words are compared, never written
  } hce_vfy_role_e;

  typedef struct packed {
    logic [JOB_ID_W-1:0] job_id;  // aclk job tracker index, < DISPATCH_WINDOW
    logic [QID_W-1:0]    queue;
    logic [15:0]         sq_idx;
    hce_desc_t           desc;    // validated descriptor
    hce_job_vfy_t        vfy;     // recomputation (build option VERIFY)
  } hce_job_t;

  // Aclk job-table entry written by the queue manager when it launches a job.
  typedef struct packed {
    logic [QID_W-1:0]  queue;
    logic [15:0]       sq_idx;
    logic [TAG_W-1:0]  tag;
    logic [ADDR_W-1:0] dst_addr;
    logic [LEN_W-1:0]  out_len;   // resolved output length in bytes
    logic              irq;
  } hce_jt_entry_t;

  // Completion for a job that never reached the engine (DESC_INVALID, DESC_BUS, DESC_ECC,
  // ABORTED while still queued): queue manager -> completion writer.
  typedef struct packed {
    logic [QID_W-1:0] queue;
    logic [15:0]      sq_idx;
    logic [TAG_W-1:0] tag;
    hce_status_e      status;
    logic [15:0]      detail;
  } hce_direct_cpl_t;

  // ---------------------------------------------------------------------------------------------
  // Core job: dispatcher -> core cluster (eclk).
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic                 masked;        // two-share Keccak job (MASKED_KECCAK builds)
    // Recomputation (VERIFY): the run's role and the other run's read stream {core, lane};
    // above the fields below, which keep their bit positions (the top-level verify tests read
    // vfy_role at [365:364]).
    hce_vfy_role_e        vfy_role;
    logic [STREAM_W-1:0]  vfy_peer;
    logic                 retry;         // second attempt after a single-group parity error
    logic                 ctx_resident;  // the lane's core state holds this context: no restore
    logic [JOB_ID_W-1:0]  job_id;
    logic [LANE_ID_W-1:0] lane;          // lane of the core that runs the job
    hce_op_e              op;
    hce_alg_e             alg;
    hce_flags_t           flags;
    logic [7:0]           ctx_slot;
    logic [7:0]           key_slot;
    logic [ADDR_W-1:0]    src_addr;
    logic [LEN_W-1:0]     src_len;
    logic [ADDR_W-1:0]    aux_addr;
    logic [15:0]          aux_len0;
    logic [15:0]          aux_len1;
    logic [LEN_W-1:0]     out_len;       // resolved: never 0 (the dispatcher applies it)
    logic [127:0]         params;
  } hce_core_job_t;

  // ---------------------------------------------------------------------------------------------
  // Read command: core cluster -> read-command FIFO (eclk -> aclk) -> read DMA.
  // One command is one contiguous byte range of one stream; the read DMA splits it into bursts
  // (16 beats at most, never across a 4 KiB boundary) and returns the bytes of each stream in
  // command order, packed from byte 0 of each beat (realigned), last set on the final beat of
  // every command.
  // ---------------------------------------------------------------------------------------------
  // A spill read (node-stack fill from the scratch buffer) carries the core's spill-write
  // sequence number of the entry it reads back: the read DMA holds the command until the write
  // DMA has taken the BRESP of that many spill bursts of the core (spill_seq_ok below), so the
  // read never overtakes the write of the same bytes.
  typedef struct packed {
    logic [STREAM_W-1:0] stream;     // {core, lane}
    logic [JOB_ID_W-1:0] job_id;
    logic [ADDR_W-1:0]   addr;
    logic [LEN_W-1:0]    len;        // bytes, >= 1
    logic                spill;      // node-stack fill from the scratch buffer
    logic [7:0]          spill_seq;  // spill: spill bursts of the core that must be complete
  } hce_rd_cmd_t;

  // Read-data beat side channel: read DMA -> read-data FIFO of one stream (aclk -> eclk).
  // nbytes counts valid bytes from byte 0; it is the full beat except on the last beat.
  typedef struct packed {
    logic [4:0] nbytes;   // 1..16 (128-bit AXI) or 1..8 (64-bit AXI)
    logic       last;     // final beat of the command
    logic       poison;   // SLVERR/DECERR or uncorrectable reorder-buffer error in this beat
    logic       bus_err;  // 1: poison came from the bus (DATA_BUS), 0: from ECC (DATA_ECC)
  } hce_rd_meta_t;

  // ---------------------------------------------------------------------------------------------
  // Output word: core cluster -> output arbiter -> output FIFO (eclk -> aclk) -> write DMA.
  // A job's output is its DATA words (bytes from byte 0, nbytes valid) followed by exactly one
  // STATUS word. The arbiter grants whole bursts (up to OUT_BURST_WORDS DATA words or the STATUS
  // word) so words of two jobs never interleave inside a burst.
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned OUT_BURST_WORDS = 16;

  typedef enum logic {
    OUT_DATA   = 1'b0,
    OUT_STATUS = 1'b1
  } hce_out_kind_e;

  // Spill burst (node-stack overflow of a TREE job): one header word (DATA, spill and
  // spill_hdr set, data[ADDR_W-1:0] = the 64-byte aligned scratch address, data[ADDR_W+1:
  // ADDR_W] = the core, bits above zero) and then
  // SPILL_BURST_WORDS DATA words with spill set (nbytes 8), burst_end on the last; it is one
  // arbiter burst. The write DMA writes it with ID {IDC_SPILL, core} (so the BRESPs of one
  // core's spill bursts return in order), counts it in the job's outstanding writes (the
  // completion waits for it; an error BRESP ends the job WRITE_BUS) and not in out_bytes.
  localparam int unsigned SPILL_BURST_WORDS = 8;  // one 64-byte node-stack entry
  // Spill credits: the spill bursts of one core between the output arbiter's grant of their
  // header word and their BRESP, the write DMA's in-flight bursts of a core (SPILL_PER_CORE)
  // and its spill park (one), so no spill burst waits at the write DMA's closed-burst head for
  // room. The write DMA returns them as a Gray-coded count (SPILL_RET_W bits, wrapping) of its
  // spill BRESPs per core.
  localparam int unsigned SPILL_CREDITS = 5;
  localparam int unsigned SPILL_RET_W = 3;  // SPILL_CREDITS < 2 ** SPILL_RET_W
  typedef logic [SPILL_RET_W-1:0] hce_spill_cr_t;  // one core's Gray count of spill BRESPs

  typedef struct packed {
    hce_out_kind_e       kind;
    logic [JOB_ID_W-1:0] job_id;
    logic [WORD_W-1:0]   data;       // DATA: output bytes, byte 0 in bits 7:0
    logic [3:0]          nbytes;     // DATA: 1..8 valid bytes
    logic                burst_end;  // DATA: last word of an arbiter burst
    logic                spill;      // DATA: word of a spill burst (header or data)
    logic                spill_hdr;  // DATA with spill: the header, data = scratch address
    hce_status_e         status;     // STATUS: job status
    logic [15:0]         detail;     // STATUS: error detail
  } hce_out_word_t;

  // Spill-read ordering: the write DMA counts the completed spill bursts of each core (8 bits,
  // wrapping); a spill read with sequence number n may issue once (done - n) mod 256 < 128.
  function automatic logic spill_seq_ok(logic [7:0] done_cnt, logic [7:0] seq);
    return ((done_cnt - seq) & 8'h80) == 8'h00;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // CSR bridge to the engine domain: CSR block -> (aclk -> eclk) -> engine registers, and back.
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned CSR_ADDR_W = 14;  // 16 KiB register space, byte address

  typedef struct packed {
    logic [CSR_ADDR_W-1:0] addr;
    logic                  write;
    logic [31:0]           wdata;
    logic [3:0]            wstrb;
  } hce_csr_req_t;

  typedef struct packed {
    logic [31:0] rdata;
    logic        error;  // SLVERR to the AXI4-Lite host
  } hce_csr_rsp_t;

  // ---------------------------------------------------------------------------------------------
  // Key load: sideband port or CSRs -> key-load FIFO (aclk -> eclk) -> key store.
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic                   zeroize;  // 1: zeroize the slot, key and len ignored
    logic [KEY_ID_W-1:0]    slot;
    logic [KEY_BYTES_W-1:0] len;      // key length in bytes, 1..64
    logic [7:0]             policy;   // hce_key_policy_t bits
    logic [KEY_W-1:0]       key;      // byte 0 in bits 7:0
  } hce_key_load_t;

  // Key store request: core cluster -> key store (eclk), one port per cluster, valid/ready.
  //   ACQUIRE: check the slot for the job (op, alg) and, when the answer is ST_OK, make the
  //            (core, lane) a holder of the slot; one hce_key_rsp_t answers it.
  //   FETCH  : stream the held slot's key bytes to the lane (hce_key_beat_t), no response.
  //   RELEASE: the lane is no longer a holder (its last key use is done, or its job ended).
  typedef enum logic [1:0] {
    KEY_REQ_ACQUIRE = 2'd0,
    KEY_REQ_FETCH   = 2'd1,
    KEY_REQ_RELEASE = 2'd2
  } hce_key_req_op_e;

  typedef struct packed {
    logic                 masked;  // ACQUIRE: the job is masked (the MASKED_ONLY check)
    hce_key_req_op_e      op;
    logic [LANE_ID_W-1:0] lane;
    logic [KEY_ID_W-1:0]  slot;    // < NUM_KEYS (the queue manager checks it)
    hce_op_e              jop;     // ACQUIRE: the job's operation (HMAC, KMAC)
    hce_alg_e             alg;     // ACQUIRE: the job's algorithm
  } hce_key_req_t;

  // Answer to an ACQUIRE (no ready: the cluster always takes it), in request order per port.
  // status: ST_OK, ST_KEY_EMPTY (slot not valid), ST_KEY_ZEROIZED (a zeroize or a load of the
  // slot is pending), ST_KEY_POLICY (the policy forbids op/alg). Checked in that order.
  typedef struct packed {
    logic [LANE_ID_W-1:0]   lane;
    hce_status_e            status;
    logic [KEY_BYTES_W-1:0] len;     // key length 0..64 (ST_OK)
    logic [7:0]             gen;     // slot generation (ST_OK): saved in, and checked against, the
                                     // metadata of an HMAC or KMAC session context
  } hce_key_rsp_t;

  // Key bytes of a FETCH: ceil(len / 8) beats (none for an empty key), byte 0 in bits 7:0,
  // bytes at and above nbytes zero, valid/ready. err: this beat's RAM word had a double-bit
  // error (the store has invalidated the slot): the lane ends its job ST_KEY_ECC.
  typedef struct packed {
    logic [LANE_ID_W-1:0] lane;
    logic [WORD_W-1:0]    data;
    logic [3:0]           nbytes;  // 1..8
    logic                 last;
    logic                 err;
  } hce_key_beat_t;

  localparam int unsigned KEY_SLOT_WORDS = KEY_W / WORD_W;  // 8 RAM words per slot

  // Key-slot policy: which operations may use the slot.
  typedef struct packed {
    logic rsvd;
    logic masked_only;    // MASKED_KECCAK builds: only masked jobs may use the slot
    logic kmac256;
    logic kmac128;
    logic hmac_sha512;    // HMAC with SHA-384, SHA-512, SHA-512/224, SHA-512/256
    logic hmac_sha256;    // HMAC with SHA-224, SHA-256
    logic sideband_only;  // no CSR load replaces the slot's key (kept by a zeroize)
    logic sideband;       // informational: slot was loaded over the sideband port
  } hce_key_policy_t;

  // ---------------------------------------------------------------------------------------------
  // RAS: RAM identifiers, ECC injection and events.
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [3:0] {
    RAM_RD_BUF     = 4'd0,  // read reorder buffer (aclk)
    RAM_DESC_BUF   = 4'd1,  // descriptor prefetch buffer (aclk)
    RAM_CTX        = 4'd2,  // context store (eclk)
    RAM_KEY        = 4'd3,  // key store (eclk)
    RAM_NODE_STACK = 4'd4,  // node stacks, one per core (eclk)
    RAM_STATE_BANK = 4'd5,  // state-bank lane parity, one per core (eclk; not a RAM)
    RAM_MIDSTATE   = 4'd6,  // CHAIN/TREE midstate storage parity, one per core (eclk)
    RAM_PKT_BUF    = 4'd7,  // inline packet buffer (aclk; builds with INLINE_EN only)
    RAM_NONE       = 4'hF   // error-log records of errors that are not RAM errors
  } hce_ram_id_e;
  localparam int unsigned NUM_RAM_IDS = 8;

  // Injection request to one protected RAM: the next write (or state-bank write) has the given
  // bits of its code word flipped. Armed until it fires; fired is reported back as a pulse.
  // SECDED RAMs: bit_a (and bit_b when dbl) are code-word bit positions. State bank: bit_a is
  // the bank lane (0..24), bit_b the data bit, and dbl also flips bit_b ^ 32 (the other half,
  // so both parity groups of the lane fail).
  typedef struct packed {
    logic       arm;
    logic       dbl;    // SECDED: 1 flips bit_a and bit_b, 0 bit_a only; state bank: see above
    logic [7:0] bit_a;
    logic [7:0] bit_b;
  } hce_ecc_inj_t;

  // One ECC or parity event from a protected RAM read.
  typedef struct packed {
    logic        corr;    // single-bit error corrected
    logic        uncorr;  // double-bit error detected
    logic [15:0] addr;    // RAM word address (or lane index for the state bank)
  } hce_ecc_evt_t;

  // Error-log record: completion writer / engine -> RAS log.
  typedef struct packed {
    hce_status_e      status;
    logic [QID_W-1:0] queue;
    logic [15:0]      sq_idx;
    logic [TAG_W-1:0] tag;
    hce_ram_id_e      ram;
    logic [15:0]      addr;    // RAM address or slot, else detail
  } hce_err_rec_t;

  // RAS event: engine domain -> RAS event FIFO (eclk -> aclk). A word with corr or uncorr set
  // is counted by the RAS unit. A word with neither set is a scrub report: a scrubber found an
  // uncorrectable word at evt.addr that no job read (the RAM's own read event has counted it);
  // the RAS unit writes a no-job error-log record for it and counts nothing.
  typedef struct packed {
    hce_ram_id_e          ram;
    logic [CORE_ID_W-1:0] core;
    hce_ecc_evt_t         evt;
  } hce_ras_evt_t;

  // ---------------------------------------------------------------------------------------------
  // Context store: cluster <-> context store (eclk), one request port and one response port per
  // cluster. A slot is CTX_SLOT_WORDS 64-bit words at RAM word address {slot, word}; the slot's
  // valid bit lives in flops of the store. Requests are valid/ready; read responses come back in
  // request order, without a ready (the cluster always takes them).
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned CTX_SLOT_W = 6;  // store slot index (valid ids < NUM_CONTEXTS)
  localparam int unsigned CTX_WIDX_W = 6;  // word index inside a slot
  localparam int unsigned CTX_SLOT_WORDS = 1 << CTX_WIDX_W;
  // Slot layout (word indexes).
  localparam int unsigned CTX_W_META = 0;  // hce_ctx_meta_t, written last by a save
  localparam int unsigned CTX_W_COUNT = 1;  // 1..2: 128-bit message byte count, low word first
  localparam int unsigned CTX_W_STATE = 3;  // 3..27: SHA-2 H0..H7 (3..10), Keccak lanes 0..24
  localparam int unsigned CTX_W_PART = 28;  // 28..48: partial-block words (format: cluster spec)
  localparam int unsigned CTX_W_USED = 49;  // words 49..63 are never written

  typedef enum logic [1:0] {
    CTX_OP_READ  = 2'd0,  // read word widx of slot; one response
    CTX_OP_WRITE = 2'd1,  // write wdata to word widx of slot; with set_valid the slot is valid
    CTX_OP_INVAL = 2'd2   // mark the slot invalid (no RAM access)
  } hce_ctx_op_e;

  typedef struct packed {
    hce_ctx_op_e           op;
    logic [CTX_SLOT_W-1:0] slot;
    logic [CTX_WIDX_W-1:0] widx;
    logic                  set_valid;  // WRITE: the save is complete once this word is written
    logic [WORD_W-1:0]     wdata;
  } hce_ctx_req_t;

  typedef struct packed {
    logic [WORD_W-1:0] rdata;       // corrected word
    logic              slot_valid;  // the slot was valid when the word was read
    logic              corr;        // single-bit error corrected in this word
    logic              uncorr;      // double-bit error: the store has invalidated the slot
  } hce_ctx_rsp_t;

  // Metadata word of a saved context (word CTX_W_META).
  typedef struct packed {
    logic [7:0] rsvd;
    logic [7:0] key_gen;     // generation of the key slot when the session started (MACs)
    logic [7:0] key_slot;    // key slot of an HMAC or KMAC session
    logic [7:0] sqz_pos;     // squeeze phase: bytes of the current rate block already output
    logic [7:0] part_bytes;  // absorb phase: bytes held in the partial-block words
    logic [7:0] flags;       // [0] squeeze phase (XOF finished, output continues with SQUEEZE)
    hce_op_e    op;          // operation of the session (HASH, HMAC, KMAC)
    logic [3:0] rsvd_alg;
    hce_alg_e   alg;         // algorithm of the session; a restore in another one fails
  } hce_ctx_meta_t;

  // Background scrub control of the SECDED RAMs (REG_SCRUB_CTRL).
  typedef struct packed {
    logic        enable;
    logic [15:0] interval;  // cycles between two scrub reads of one RAM (0 reads as 1)
  } hce_scrub_ctrl_t;

  // STATUS word that passed the output arbiter: output arbiter -> dispatcher, engine registers.
  typedef struct packed {
    logic [JOB_ID_W-1:0] job_id;
    hce_status_e         status;  // ST_RETRY: the job runs again
    logic [15:0]         detail;
  } hce_done_t;

  // ---------------------------------------------------------------------------------------------
  // Register map (byte offsets in the AXI4-Lite space).
  // Per-queue blocks sit at QREG_BASE + q * QREG_STRIDE.
  // ---------------------------------------------------------------------------------------------
  localparam logic [31:0] HCE_ID_VALUE = 32'h4843_4531;  // "HCE1"
  localparam logic [31:0] HCE_VERSION_VALUE = 32'h0001_0000;

  localparam int unsigned REG_ID = 'h000;  // RO
  localparam int unsigned REG_VERSION = 'h004;  // RO
  localparam int unsigned REG_CFG0 = 'h008;  // RO cores, queues, contexts, keys
  localparam int unsigned REG_CFG1 = 'h00C;  // RO data bytes, rd/wr outstanding, prefetch
  localparam int unsigned REG_CFG2 = 'h010;  // RO read buffer bytes, stack, window
  localparam int unsigned REG_CFG3 = 'h014;  // RO AXI ID width, address width
  localparam int unsigned REG_FEATURE = 'h018;  // RO HCE_FEATURES: functions this build runs
  localparam int unsigned REG_CTRL = 'h020;  // RW [0] engine enable
  localparam int unsigned REG_STATUS = 'h024;  // RO [0] idle
  localparam int unsigned REG_INTR_RAW = 'h040;  // RW1C [NUM_QUEUES-1:0] CQ, [16] error
  localparam int unsigned REG_INTR_MASK = 'h044;  // RW 1 = enabled
  localparam int unsigned REG_INTR_STATUS = 'h048;  // RO raw & mask
  localparam int unsigned REG_ERR_CAUSE = 'h04C;  // RW1C causes of the error interrupt
  localparam int unsigned REG_ERR_CAUSE_EN = 'h050;  // RW causes that set INTR_RAW[16]

  localparam int unsigned QREG_BASE = 'h100;
  localparam int unsigned QREG_STRIDE = 'h040;
  localparam int unsigned QREG_SQ_BASE_LO = 'h00;  // RW, 64-byte aligned
  localparam int unsigned QREG_SQ_BASE_HI = 'h04;  // RW
  localparam int unsigned QREG_CQ_BASE_LO = 'h08;  // RW, 16-byte aligned
  localparam int unsigned QREG_CQ_BASE_HI = 'h0C;  // RW
  localparam int unsigned QREG_SIZE = 'h10;  // RW [3:0] log2 SQ entries, [11:8] log2 CQ entries
  localparam int unsigned QREG_SQ_TAIL = 'h14;  // RW doorbell
  localparam int unsigned QREG_SQ_HEAD = 'h18;  // RO
  localparam int unsigned QREG_CQ_HEAD = 'h1C;  // RW software consumer index
  localparam int unsigned QREG_CQ_TAIL = 'h20;  // RO
  localparam int unsigned QREG_CTRL = 'h24;  // RW [0] enable, [1] halt policy, [15:8] weight
  localparam int unsigned QREG_STATUS = 'h28;  // RO [0] halted, [1] idle, [15:8] jobs in flight
  localparam int unsigned QREG_CMD = 'h2C;  // WO [0] restart, [1] abort; reads 0
  localparam int unsigned QREG_IRQ_COAL = 'h30;  // RW [7:0] count threshold, [31:16] timer
  localparam int unsigned QREG_CPL_CNT = 'h34;  // RO completion records written; write clears
  localparam int unsigned QREG_ERR_CNT = 'h38;  // RO non-OK records written; write clears

  localparam int unsigned REG_ERRLOG_STATUS = 'h400;  // RO [7:0] entries, [8] overflow
  localparam int unsigned REG_ERRLOG_DATA0 = 'h404;  // RO [7:0] status [11:8] ram [14:12] q
  localparam int unsigned REG_ERRLOG_DATA1 = 'h408;  // RO tag
  localparam int unsigned REG_ERRLOG_DATA2 = 'h40C;  // RO [15:0] sq index, [31:16] addr
  localparam int unsigned REG_ERRLOG_POP = 'h410;  // WO any write pops the head record
  localparam int unsigned REG_CORR_CNT_BASE = 'h420;  // RO, one per RAM id; write clears
  localparam int unsigned REG_INJECT = 'h460;  // RW [3:0] ram [4] dbl [5] arm [9:8] core
  localparam int unsigned REG_INJECT_BITS = 'h464;  // RW [7:0] bit a, [15:8] bit b
  localparam int unsigned REG_SCRUB_CTRL = 'h468;  // RW [0] enable, [31:16] interval
  localparam int unsigned REG_LOCK = 'h470;  // W1S [0] INJ_LOCK [1] KEY_CSR_LOCK; RO [8] INJ_EN
                                             //     [9] injection allowed
  localparam int unsigned REG_LOCK_CNT = 'h474;  // RO [15:0] injection writes refused, [31:16]
                                                 //    key operations refused; write clears
  // Recomputation (build option VERIFY; unmapped in a build without it)
  localparam int unsigned REG_VERIFY_CTRL = 'h4A0;  // RW [0] placement mode, [9:8] reserved core
  localparam int unsigned REG_VERIFY_TIMEOUT = 'h4A4;  // RW [23:0] compare time-out, eclk cycles

  localparam int unsigned REG_KEY_DATA_BASE = 'h500;  // WO 16 words of key; read as zero
  localparam int unsigned REG_KEY_CTRL = 'h540;  // WO [7:0] slot [14:8] len [23:16] policy
                                                 //    [31] commit
  localparam int unsigned REG_KEY_ZEROIZE = 'h544;  // WO [7:0] slot [31] go (key-load path)
  localparam int unsigned REG_KEY_STATUS = 'h548;  // RO [15:0] slot valid
  localparam int unsigned REG_KEY_PENDING = 'h54C;  // RO [15:0] zeroize pending

  localparam int unsigned REG_CTX_INVALIDATE = 'h580;  // WO [7:0] slot [31] go
  localparam int unsigned REG_CTX_VALID_LO = 'h584;  // RO slot valid bits 31:0
  localparam int unsigned REG_CTX_VALID_HI = 'h588;  // RO slot valid bits 63:32

  // Inline stream registers (builds with INLINE_EN only; SLVERR otherwise).
  localparam int unsigned REG_INL_CTRL = 'h4C0;  // RW [0] enable, [1] flush (reads 1 while busy)
  localparam int unsigned REG_INL_STATUS = 'h4C4;  // RO [0] flush busy [1] idle [15:8] packets
  localparam int unsigned REG_INL_FREE = 'h4C8;  // RO free buffer bytes
  localparam int unsigned REG_INL_PKT_CNT = 'h4CC;  // RO packets received (wraps); write clears
  localparam int unsigned REG_INL_ERR_CNT = 'h4D0;  // RO [15:0] STREAM_TID [31:16] too-long; WC
  localparam int unsigned REG_INL_POISON_CNT = 'h4D4;  // RO poisoned packets; write clears
  localparam int unsigned REG_INL_RING_SEL = 'h4D8;  // RW [3:0] profile read by INL_RING_IDX
  localparam int unsigned REG_INL_RING_IDX = 'h4DC;  // RO [15:0] next digest-ring index
  // Stream profiles: 16 blocks of 8 words at PRF_BASE + tid * PRF_STRIDE.
  localparam int unsigned PRF_BASE = 'h600;
  localparam int unsigned PRF_STRIDE = 'h020;
  localparam int unsigned PRF_CTRL = 'h00;  // [0] en [1] mode [3:2] op [7:4] alg [10:8] queue
                                            // [23:16] key slot [31:24] weight
  localparam int unsigned PRF_OUT_LEN = 'h04;  // [15:0] output bytes (0: the default)
  localparam int unsigned PRF_MAX_LEN = 'h08;  // maximum packet length in hashed bytes
  localparam int unsigned PRF_AUX_LO = 'h0C;  // string pointer bits 31:0
  localparam int unsigned PRF_AUX_HI = 'h10;  // [15:0] pointer bits 47:32 [31:16] aux_len0
  localparam int unsigned PRF_LEN1 = 'h14;  // [15:0] aux_len1 [31:16] RECORD slot size
  localparam int unsigned PRF_RING_LO = 'h18;  // RECORD digest-ring base bits 31:0
  localparam int unsigned PRF_RING_HI = 'h1C;  // [15:0] base bits 47:32 [31:16] slot count

  // Engine-domain window: offsets at or above ENG_REG_BASE are forwarded over the CSR crossing.
  localparam int unsigned ENG_REG_BASE = 'h800;

  // REG_ERR_CAUSE bits. Each cause event sets its bit; a set bit that is enabled in
  // REG_ERR_CAUSE_EN sets INTR_RAW[16] in the same cycle.
  localparam int unsigned ERR_CAUSE_JOB = 0;  // error-log record of a non-OK completion logged
  localparam int unsigned ERR_CAUSE_RAM = 1;  // no-job record of an uncorrectable RAM word logged
  localparam int unsigned ERR_CAUSE_OVF = 2;  // a record was dropped: the error log was full
  // Entropy input (MASKED_KECCAK): a repeated seed word, or a masked job's entropy time-out.
  localparam int unsigned ERR_CAUSE_ENTROPY = 3;
  localparam int unsigned ERR_CAUSE_INJ_REFUSED = 5;  // an injection register write was refused
  localparam int unsigned ERR_CAUSE_KEY_REFUSED = 6;  // a CSR key load or zeroize was refused
  // Recompute mismatch (ST_FAULT record of a verified job); set only in builds with VERIFY.
  localparam int unsigned ERR_CAUSE_FAULT = 4;
  // Inline stream errors (STREAM_TID, PACKET_TOO_LONG); set only in builds with INLINE_EN.
  localparam int unsigned ERR_CAUSE_STREAM = 7;
  localparam int unsigned ERR_CAUSE_W = 8;  // bit 3 only with MASKED_KECCAK, bit 4 only with
                                            // VERIFY, bit 7 only with INLINE_EN

  // Error log: depth, and the SQ index of a record that no job completion reports (an
  // uncorrectable word found by a scrubber). Real SQ indexes are below 4096.
  localparam int unsigned ERRLOG_DEPTH = 16;
  localparam logic [15:0] ERRLOG_NO_JOB_SQ_IDX = 16'hFFFF;

  // REG_FEATURE bits: functions of this build. A unit that lands sets its bit in HCE_FEATURES.
  localparam int unsigned FEAT_SHA2 = 0;  // SHA-2 hashing
  localparam int unsigned FEAT_SHA3 = 1;  // SHA-3 and SHAKE
  localparam int unsigned FEAT_CSHAKE = 2;  // cSHAKE
  localparam int unsigned FEAT_HMAC = 3;
  localparam int unsigned FEAT_KMAC = 4;
  localparam int unsigned FEAT_CHAIN = 5;
  localparam int unsigned FEAT_TREE = 6;
  localparam int unsigned FEAT_SESSIONS = 7;  // multi-part sessions with the context store
  localparam int unsigned FEAT_KEY_STORE = 8;
  localparam int unsigned FEAT_PAIRING = 9;  // dual-lane pairing of SHA-224/256 jobs
  localparam int unsigned FEAT_PAR_RETRY = 10;  // retry after a single-group parity error
  localparam int unsigned FEAT_SCRUB_BUS = 11;  // scrubbing of the descriptor and read buffers
  localparam int unsigned FEAT_SCRUB_ENG = 12;  // scrubbing of the engine-domain RAMs
  localparam int unsigned FEAT_INJ_ENG = 13;  // injection into the engine-domain RAMs and parity
  localparam int unsigned FEAT_IRQ_COAL = 14;  // CQ interrupt coalescing
  localparam int unsigned FEAT_QUEUE_CNT = 15;  // per-queue completion and error counters
  localparam int unsigned FEAT_SAMPLE = 16;  // SAMPLE jobs (rejection sampling)
  localparam int unsigned FEAT_SHA2_2R = 17;  // two SHA-2 rounds per cycle (top-level option)
  localparam int unsigned FEAT_MASKED = 18;  // masked Keccak jobs (clear until the flag is legal)
  localparam int unsigned FEAT_INLINE = 19;  // AXI4-Stream inline path (top-level option)
  // Fault detection by recomputation (top-level option VERIFY); not in HCE_FEATURES until the
  // option is complete.
  localparam int unsigned FEAT_VERIFY = 20;
  localparam int unsigned FEAT_CLK_GATE = 21;  // idle clock gating of the clusters
  localparam int unsigned FEAT_LOCKS = 22;  // inj_en_i, INJ_LOCK, KEY_CSR_LOCK, SIDEBAND_ONLY
  localparam logic [31:0] HCE_FEATURES = (32'd1 << FEAT_SHA2) | (32'd1 << FEAT_SHA3) |
      (32'd1 << FEAT_CSHAKE) | (32'd1 << FEAT_HMAC) | (32'd1 << FEAT_KMAC) |
      (32'd1 << FEAT_CHAIN) | (32'd1 << FEAT_TREE) | (32'd1 << FEAT_SESSIONS) |
      (32'd1 << FEAT_KEY_STORE) | (32'd1 << FEAT_PAIRING) |
      (32'd1 << FEAT_PAR_RETRY) | (32'd1 << FEAT_SCRUB_BUS) | (32'd1 << FEAT_SCRUB_ENG) |
      (32'd1 << FEAT_INJ_ENG) | (32'd1 << FEAT_IRQ_COAL) | (32'd1 << FEAT_QUEUE_CNT) |
      (32'd1 << FEAT_SAMPLE) | (32'd1 << FEAT_CLK_GATE) | (32'd1 << FEAT_LOCKS);

  // Per-queue configuration from the CSR block to the queue manager and completion writer.
  typedef struct packed {
    logic [ADDR_W-1:0]     sq_base;
    logic [ADDR_W-1:0]     cq_base;
    logic [3:0]            sq_log2;
    logic [3:0]            cq_log2;
    logic                  enable;
    logic                  halt_policy;  // 1: HALT on error, 0: CONTINUE
    logic [7:0]            weight;       // WRR weight, 0 is read as 1
    logic [RING_IDX_W-1:0] sq_tail;      // software producer index
    logic [RING_IDX_W-1:0] cq_head;      // software consumer index
    logic                  verify;       // QREG_CTRL[2] VERIFY policy (build option VERIFY)
  } hce_qcfg_t;


  // ---------------------------------------------------------------------------------------------
  // Core cluster internals shared by the controller, padding, unified core and squeeze units.
  // ---------------------------------------------------------------------------------------------
  // Core command: cluster controller -> unified core. The core holds one command beyond the one
  // it is executing, so CORE_BLOCK commands issue back to back without a bubble.
  typedef enum logic [2:0] {
    CORE_INIT    = 3'd0,  // lanes in lane_mask start alg: SHA-2 H <- IV, Keccak state <- 0
    CORE_BLOCK   = 3'd1,  // compress (SHA-2) or absorb and permute (Keccak) the block buffer
    CORE_PERMUTE = 3'd2,  // Keccak-f[1600] without absorb (XOF squeeze)
    CORE_DIGEST  = 3'd3,  // copy H (SHA-2, lanes in lane_mask) or the rate lanes to squeeze
    CORE_CLEAR   = 3'd4   // zero the state bank, H, h+K+W and block buffer halves of its lanes
  } hce_core_op_e;

  typedef struct packed {
    hce_core_op_e     op;
    logic [LANES-1:0] lane_mask;  // bit 0 = lower 32-bit lane (and every 64-bit mode)
    hce_alg_e         alg;        // CORE_INIT: algorithm of the lanes in lane_mask
    logic             mid;        // CORE_INIT, SHA-2: H and a..h take the lanes' midstate
                                  // register M (written by st_wr with st_wr_mid_i) instead of
                                  // the initial value; ignored in Keccak modes. CORE_CLEAR:
                                  // the midstate store keeps its words
  } hce_core_cmd_t;

  // Block-buffer write: padding unit -> unified core, one 64-bit word per cycle.
  // Word formats: Keccak word i is rate lane i (message byte 8i in bits 7:0); SHA-512 family
  // word i is W_i (message byte 8i in bits 63:56); SHA-224/256 word i carries lane 0's W_i in
  // bits 31:0 and lane 1's W_i in bits 63:32, each big-endian, written under half_mask. A
  // SHA-224/256 pair write (idx 24 + k, k = 0..7, hce_core_pkg::BB_PAIR_BASE) fills one lane's
  // half of words 2k and 2k+1 in one cycle: data bits 31:0 go to word 2k, bits 63:32 to 2k+1.
  typedef struct packed {
    logic [4:0]        idx;        // word 0..20, or a SHA-224/256 pair 24..31
    logic [LANES-1:0]  half_mask;  // 2'b11 for 64-bit words; one bit per 32-bit half otherwise
    logic [WORD_W-1:0] data;
  } hce_bb_wr_t;

  // Block-buffer patch of one lane's CHAIN step (chain sequencer -> unified core): applied in
  // the start cycle of the lane's CORE_INIT while en is set. Message byte p (0..BB_BYTES-1, in
  // message order: SHA-224/256 byte p of the lane's block, SHA-384/512 byte p of W0..W15, Keccak
  // byte p of the rate) takes byte p - fb_off of the step output where fb_be[p] is set (SHA-2:
  // H0..H7 big-endian, the lane's half for SHA-224/256; Keccak: state lanes 0..7, byte j of
  // lane j / 8 at bits 8 (j mod 8)), then counter window c (c = 0, then 1: its bytes stand)
  // where ctr_be[c][q] is set for p = 4 ctr_word[c] + q; every other byte keeps its value.
  localparam int unsigned BB_BYTES = BLK_WORDS * WORD_BYTES;  // 168: the SHAKE128 rate
  localparam int unsigned BB_UNIT_W = 6;  // 4-byte unit index of a counter window, 0..41

  typedef struct packed {
    logic                      en;        // patch at the lane's next CORE_INIT
    logic [BB_BYTES-1:0]       fb_be;     // message bytes that take an output byte
    logic [7:0]                fb_off;    // message byte of output byte 0
    logic [1:0]                ctr_en;    // counter window used
    logic [1:0][BB_UNIT_W-1:0] ctr_word;  // 4-byte unit of the window's byte 0
    logic [1:0][7:0]           ctr_be;    // window bytes written (bit q: byte 4w + q)
    logic [1:0][7:0][7:0]      ctr_win;   // window bytes, byte q in [q]
  } hce_bb_patch_t;

  // Squeeze command: cluster controller -> squeeze unit, one per digest copy.
  typedef struct packed {
    logic [JOB_ID_W-1:0]  job_id;
    logic [LANE_ID_W-1:0] lane;    // SHA-224/256: which 32-bit half holds the digest
    hce_alg_e             alg;
    logic [7:0]           skip;    // bytes of this copy already output (squeeze position)
    logic [7:0]           nbytes;  // bytes to output from this copy after skip, >= 1
    logic                 last;    // final chunk of the job's output
    logic                 fb;      // feedback: the words go to the chain and tree sequencer
                                   // (sqz out_fb_o), never to the output register
  } hce_sqz_cmd_t;

  // State save / restore word index: SHA-2 uses 0..7 (H0..H7, per lane for SHA-224/256),
  // Keccak uses 0..24 (lane x + 5y at index x + 5y).
  localparam int unsigned STATE_IDX_W = 5;

  // ---------------------------------------------------------------------------------------------
  // Helpers (constant functions, elaboration-safe)
  // ---------------------------------------------------------------------------------------------
  function automatic logic alg_is_keccak(hce_alg_e alg);
    return alg >= ALG_SHA3_224;
  endfunction

  // SHA-224/256: the 32-bit family that may run dual-lane.
  function automatic logic alg_is_sha256_family(hce_alg_e alg);
    return (alg == ALG_SHA224) || (alg == ALG_SHA256);
  endfunction

  function automatic logic alg_is_xof(hce_alg_e alg);
    return (alg == ALG_SHAKE128) || (alg == ALG_SHAKE256) ||
           (alg == ALG_CSHAKE128) || (alg == ALG_CSHAKE256);
  endfunction

  function automatic logic alg_valid(logic [3:0] alg);
    return (alg <= 4'd5) || (alg >= 4'd8);
  endfunction

  // Default (and, for fixed-output modes, maximum) output length in bytes.
  function automatic logic [7:0] alg_digest_bytes(hce_alg_e alg);
    case (alg)
      ALG_SHA224:     return 8'd28;
      ALG_SHA256:     return 8'd32;
      ALG_SHA384:     return 8'd48;
      ALG_SHA512:     return 8'd64;
      ALG_SHA512_224: return 8'd28;
      ALG_SHA512_256: return 8'd32;
      ALG_SHA3_224:   return 8'd28;
      ALG_SHA3_256:   return 8'd32;
      ALG_SHA3_384:   return 8'd48;
      ALG_SHA3_512:   return 8'd64;
      ALG_SHAKE128:   return 8'd32;
      ALG_SHAKE256:   return 8'd64;
      ALG_CSHAKE128:  return 8'd32;
      ALG_CSHAKE256:  return 8'd64;
      default:        return 8'd0;
    endcase
  endfunction

  // Block (SHA-2) or rate (Keccak) size in bytes.
  function automatic logic [7:0] alg_block_bytes(hce_alg_e alg);
    case (alg)
      ALG_SHA224, ALG_SHA256:                                 return 8'd64;
      ALG_SHA384, ALG_SHA512, ALG_SHA512_224, ALG_SHA512_256: return 8'd128;
      ALG_SHA3_224:                                           return 8'd144;
      ALG_SHA3_256, ALG_SHAKE256, ALG_CSHAKE256:              return 8'd136;
      ALG_SHA3_384:                                           return 8'd104;
      ALG_SHA3_512:                                           return 8'd72;
      ALG_SHAKE128, ALG_CSHAKE128:                            return 8'd168;
      default:                                                return 8'd0;
    endcase
  endfunction

endpackage
