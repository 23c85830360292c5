// hce_disp_pkg: types and register offsets of the engine front end (dispatcher side).
// Function : the engine command that crosses the job FIFO (a job, or an engine abort ordered
//            behind every job sent before it), the dispatcher's job-table entry state, its
//            residency record, the job classes used for lane pairing, context serialization
//            and residency, and the byte offsets and fields of the engine-domain registers.
// Latency  : none (definitions only).
// Handshake: the engine command travels valid/ready like every other payload.
package hce_disp_pkg;
  import hce_pkg::*;

  // Engine command: queue manager (job or abort) -> job FIFO (aclk -> eclk) -> dispatcher.
  // The abort travels in the job FIFO so that it reaches the dispatcher after every job the
  // queue manager launched before it: such a job is then either in the window or running,
  // and the abort reaches it.
  typedef enum logic {
    ENG_CMD_JOB   = 1'b0,
    ENG_CMD_ABORT = 1'b1
  } hce_eng_cmd_kind_e;

  typedef struct packed {
    hce_eng_cmd_kind_e     kind;
    logic [MAX_QUEUES-1:0] abort_mask;  // ABORT: queues whose jobs end ST_ABORTED
    hce_job_t              job;         // JOB: the launched job
  } hce_eng_cmd_t;

  // Job-table entry state (one entry per job id).
  typedef enum logic [2:0] {
    ENT_FREE   = 3'd0,  // no job
    ENT_WAIT   = 3'd1,  // waiting for its turn and a free core
    ENT_ISSUE  = 3'd2,  // in the issue register, offered to the chosen core
    ENT_RUN    = 3'd3,  // accepted by a core; ends when its STATUS word leaves the arbiter
    ENT_ABORT  = 3'd4,  // aborted before it ran; needs a STATUS word from the dispatcher
    ENT_STATUS = 3'd5   // its ST_ABORTED word is in the dispatcher's status register
  } hce_ent_state_e;

  // Context identity as the residency table compares it. A record holds the key of the context
  // that a job saved on its core-lane (a record of a 64-bit or Keccak job sits on lane 0 and
  // covers both halves); a job that restores a context starts from the record whose key equals
  // its own (sqz: the job's squeeze flag, which asks for a squeeze-phase context).
  typedef struct packed {
    logic [7:0] slot;  // context slot
    hce_alg_e   alg;   // algorithm and operation of the session
    hce_op_e    op;
    logic       sqz;   // squeeze-phase context (saved by an XOF last part or a squeeze job)
  } hce_res_key_t;

  // Pairing class: SHA-224/256 jobs of the operations that run on one 32-bit lane. Only these
  // may share a core with another job of the class. A TREE job owns its core (lane 0, both
  // lanes idle): the core's node stack serves one tree.
  function automatic logic job_pairs(hce_op_e op, hce_alg_e alg);
    return alg_is_sha256_family(alg) && ((op == OP_HASH) || (op == OP_HMAC) || (op == OP_CHAIN));
  endfunction

  // A SHA-224/256 TREE job of fewer than TREE_PAIR_LEAVES leaves runs on lane 0 alone and is of
  // the pairing class: it may start beside a job of the class on lane 1, and lane 1 beside it
  // is a pair target. A larger one takes a whole core and runs its nodes on both lanes. Every
  // TREE job runs on lane 0 (the core's node stack and tree sequencer are there), so a tree
  // never sits beside another tree.
  function automatic logic job_tree_small(hce_op_e op, hce_alg_e alg, logic [15:0] leaf_count);
    return (op == OP_TREE) && alg_is_sha256_family(alg) && (leaf_count < 16'(TREE_PAIR_LEAVES));
  endfunction

  // The job only reads its context slot (the cached midstate of CHAIN and TREE): such jobs on
  // one slot may run at the same time; a job that writes the slot waits for them and they for
  // it.
  function automatic logic job_reads_ctx_only(hce_op_e op);
    return (op == OP_CHAIN) || (op == OP_TREE);
  endfunction

  // The job holds its context slot in the window (jobs on one slot run one at a time): every
  // job but a one-shot one; CHAIN and TREE use the slot for their cached midstate.
  function automatic logic job_uses_ctx(hce_op_e op, logic first, logic last, logic squeeze);
    return (op == OP_CHAIN) || (op == OP_TREE) || squeeze || !(first && last);
  endfunction

  // The job writes its context back (and the cluster keeps it in the core's state): every
  // session part except the last part of a fixed-output algorithm. CHAIN and TREE count as not
  // saving; a KMAC without the XOF flag has a fixed output.
  function automatic logic job_saves_ctx(hce_op_e op, hce_alg_e alg, logic first, logic last,
                                         logic squeeze, logic xof_flag);
    logic xof;
    xof = alg_is_xof(alg) && ((op != OP_KMAC) || xof_flag);
    return (op != OP_CHAIN) && (op != OP_TREE) && !(first && last && !squeeze) &&
        !(last && !squeeze && !xof);
  endfunction

  // The job starts from a saved context (an update, a last part or a squeeze job); only such a
  // job may start from a resident context.
  function automatic logic job_restores_ctx(hce_op_e op, logic first, logic squeeze);
    return (op != OP_CHAIN) && (op != OP_TREE) && (squeeze || !first);
  endfunction

  // A SHA-384/512 or Keccak CHAIN job leaves its slot's midstate in the core's midstate store
  // (residency record on ST_OK, lane 0, both halves), and such a job may start from it.
  function automatic logic job_keeps_mid(hce_op_e op, hce_alg_e alg);
    return (op == OP_CHAIN) && !alg_is_sha256_family(alg);
  endfunction

  // Engine-domain registers: byte offsets from hce_pkg::ENG_REG_BASE.
  localparam int unsigned EREG_DISP_STATUS = 'h00;  // RO hce_disp_status_t
  localparam int unsigned EREG_LANE_BUSY = 'h04;  // RO bit 2c+l: lane l of core c busy
  localparam int unsigned EREG_LANE_SHA256 = 'h08;  // RO bit 2c+l: lane runs SHA-224/256
  localparam int unsigned EREG_LANE_ASSIGNED = 'h0C;  // RO bit 2c+l: dispatcher job on lane
  localparam int unsigned EREG_WIN_VALID = 'h10;  // RO bit j: window entry of job id j used
  localparam int unsigned EREG_WIN_RUNNING = 'h14;  // RO bit j: job id j runs on a core
  localparam int unsigned EREG_JOBS_IN = 'h18;  // RO jobs taken into the window; a write clears
  localparam int unsigned EREG_JOBS_DONE = 'h1C;  // RO jobs ended (no ST_RETRY); write clears
  localparam int unsigned EREG_JOBS_ABORTED = 'h20;  // RO jobs aborted before running; write clears
  localparam int unsigned EREG_RAS_DROPPED = 'h24;  // RO parity events lost; write clears
  localparam int unsigned EREG_TREE_LIMIT = 'h28;  // RW [8c+7:8c] node-stack limit of core c
                                                   //    (live entries on chip, 0 = stack size)
  // Masked Keccak (MASKED_KECCAK builds; read zero and ignore writes otherwise).
  localparam int unsigned EREG_ENT_STATUS = 'h40;  // RO [4c+2:4c] core c: seeded, reseed
                                                   //    pending, a masked round waiting
  localparam int unsigned EREG_ENT_WAITS = 'h44;  // RO eclk cycles a masked round or start
                                                  //    waited for the PRNG, all cores,
                                                  //    saturating; a write clears
  localparam int unsigned EREG_ENT_TIMEOUT = 'h48;  // RW eclk cycles a masked job may wait,
                                                    //    0: no time-out
  localparam int unsigned EREG_RESEED_PERMS = 'h4C;  // RW [15:0] masked permutations per seed,
                                                     //    0: never reseed
  localparam int unsigned EREG_ENT_REPEAT = 'h50;  // RO repeated seed words, saturating; a
                                                   //    write clears
  localparam int unsigned EREG_CG_CTRL = 'h80;  // RW [0] disable: cluster clocks never gated
  localparam int unsigned EREG_CG_GATED = 'h84;  // RO +4c: gated eclk cycles of core c (c = 0..3);
                                                 //    a write clears
  localparam int unsigned EREG_BLOCK_W = 8;  // the engine block: ENG_REG_BASE + 0x00..0xFF
  // Recomputation (build option VERIFY; unmapped without it)
  localparam int unsigned EREG_VFY_FAULT_CNT = 'h60;  // RO +4c: [15:0] ST_FAULT ends of jobs
                                                      //    whose primary ran on core c; write
                                                      //    clears (saturating)
  localparam int unsigned EREG_VFY_FAULT_LAST = 'h70;  // RO [1:0] primary core [2] lane [5:4]
                                                       //    copy core [6] lane [31] recorded

  // DISP_STATUS register fields.
  typedef struct packed {
    logic [18:0] rsvd_hi;        // [31:13] reads 0
    logic [4:0]  win_count;      // [12:8] window entries in use
    logic [4:0]  rsvd_lo;        // [7:3] reads 0
    logic        bad_job_id;     // [2] a job id at or above DISPATCH_WINDOW was discarded
    logic        issue_pending;  // [1] a job waits in the issue register
    logic        idle;           // [0] the window is empty
  } hce_disp_status_t;

  // ---------------------------------------------------------------------------------------------
  // Fault detection by recomputation (build option VERIFY): compare channel of the output
  // arbiter (hce_vfy_cmp) and the detail field of its ST_FAULT STATUS word.
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned VFY_LAG = 2;  // eclk from the primary's take to the copy's, at least
  localparam int unsigned VFY_FIFO_WORDS = 32;  // words per side of a compare channel
  localparam int unsigned VFY_IDX_W = 12;  // ST_FAULT detail [11:0]: index of the compared word

  // ST_FAULT detail [13:12]: what differed.
  typedef enum logic [1:0] {
    VFY_KIND_DATA    = 2'd0,  // data bytes below nbytes
    VFY_KIND_FLAGS   = 2'd1,  // nbytes, burst_end, spill, spill_hdr or the word kind
    VFY_KIND_TIMEOUT = 2'd2   // one side had no word for the time-out
  } hce_vfy_kind_e;

  typedef struct packed {
    logic [1:0]           rsvd;  // [15:14] zero
    hce_vfy_kind_e        kind;  // [13:12]
    logic [VFY_IDX_W-1:0] idx;   // [11:0] DATA words matched before the compared one (mod 4096)
  } hce_vfy_detail_t;

  // Allocation of a compare channel to a verified job: dispatcher -> output arbiter, in the
  // cycle the job's primary is loaded into the issue register (before any of its words).
  localparam int unsigned VFY_CH_W = CORE_ID_W;  // channel index (one channel per core at most)

  typedef struct packed {
    logic [VFY_CH_W-1:0]  chan;      // a channel that is not busy
    logic [JOB_ID_W-1:0]  job_id;
    logic [CORE_ID_W-1:0] prm_core;  // the primary's core and lane
    logic [LANE_ID_W-1:0] prm_lane;
    logic [CORE_ID_W-1:0] cpy_core;  // the copy's core (never the primary's) and lane
    logic [LANE_ID_W-1:0] cpy_lane;
    logic [VFY_TMO_W-1:0] tmo;       // compare time-out, 0 = none
  } hce_vfy_alloc_t;

  // ST_FAULT end of a channel's job: output arbiter -> engine registers (fault counters).
  typedef struct packed {
    logic [CORE_ID_W-1:0] prm_core;
    logic [LANE_ID_W-1:0] prm_lane;
    logic [CORE_ID_W-1:0] cpy_core;
    logic [LANE_ID_W-1:0] cpy_lane;
    hce_vfy_detail_t      detail;
  } hce_vfy_fault_t;

endpackage
