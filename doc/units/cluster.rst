Core cluster (hce_cluster)
==========================

One core cluster per unified core, in the eclk domain: the input sequencer, the padding unit,
the cluster controller, the key-store port, the chain sequencers (one per lane) and the tree
sequencer (lane 0, and lane 1 for a paired tree), the unified core and the squeeze unit, and
the output register that carries the cluster's DATA and STATUS words (and the tree sequencer's
spill bursts) to the output arbiter. A cluster runs one 64-bit SHA-2 or Keccak job, or a
SHA-384/512 or Keccak TREE job, on lane 0; one SHA-224/256 TREE job of ``TREE_PAIR_LEAVES``
leaves or more on both lanes (a paired tree); or up to two SHA-224/256 HASH, HMAC, CHAIN or
small TREE jobs, one per lane (a TREE on lane 0), in lockstep.

Files
-----

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``hce_cluster``
     - top level: instances, the padding unit's message select (sequencer or chain and tree
       sequencer per lane), the idle clock gate's terms, and the squeeze path's output into
       ``hce_cluster_out`` (``sqz_out_*``); the key-store port ``u_key`` and the padding unit
       ``u_pad`` are instantiated here
   * - ``hce_cluster_sqz``
     - squeeze path: the squeeze unit and the rejection sampler of SAMPLE jobs (start at the
       job's acceptance, end at its STATUS load, kill), the squeeze/sampler output select and
       the sampler's stop and idle terms of lane 0
   * - ``hce_cluster_cts``
     - the chain sequencers (one per lane) and the tree sequencer, the chain/tree channel
       select per lane, the chain sequencers' block-buffer patch ports to the core
   * - ``hce_cluster_out``
     - output mux and register: squeeze, tree sequencer and the two STATUS registers; feedback
       words to the lanes' chain and tree sequencers; drop of a killed job's squeeze words
   * - ``hce_seq``
     - read commands per lane (auxiliary, then source), read beats to 64-bit words, poison
       detection and drain
   * - ``hce_pad``
     - padding and framing (see :doc:`padding`)
   * - ``hce_cluster_lanes``
     - cluster controller (instance ``u_lanes``): the lane control ``u_ctrl``, the issue unit
       ``u_issue`` and the save/restore engine ``u_ctx`` and the wires between them; its ports
       to the key-store port, the core and the chain and tree sequencers are packed structs
       (``hce_cl_key_req_t``, ``hce_cl_key_ans_t``, ``hce_cl_core_rpt_t``,
       ``hce_cl_st_port_t``, ``hce_cl_cts_err_t`` in ``hce_cluster_pkg``); no logic of its own
   * - ``hce_cluster_ctrl``
     - lane control: core-command and save/restore requests of the lanes from their states,
       the kill outputs; instantiates ``hce_cluster_state``, ``hce_cluster_job``,
       ``hce_cluster_grant`` and ``hce_cluster_evt``
   * - ``hce_cluster_state``
     - lane state machines per pass (sessions, residency, MAC, HMAC outer pass, CHAIN/TREE
       passes, paired TREE jobs, clear, status) with their flags (``hce_lane_flags_t``) and the
       transition terms the lane control uses
   * - ``hce_cluster_job``
     - job acceptance (lane rule, paired TREE on both lanes, the padding start's priority),
       the sequencer, chain and tree sequencer and key-store starts of the accept cycle;
       instantiates ``hce_cluster_dec`` and ``hce_cluster_lane``
   * - ``hce_cluster_grant``
     - padding starts after the accept cycle (key answer, HMAC outer pass, CHAIN/TREE passes,
       lowest lane first), pass grants (``bb_patch`` passes without padding), key FETCH, the
       midstate check and pass rewrite (``pass_eff``); instantiates ``hce_cluster_mid``
   * - ``hce_cluster_evt``
     - kill events of both lanes (context errors, the join of a paired tree's lanes, the
       window in which an event still ends the job), each lane's status, detail and retry bit;
       instantiates ``hce_cluster_kill`` and ``hce_cluster_status``
   * - ``hce_cluster_lane``
     - job fields of both lanes (loaded on accept), the current pass, the output position
       (bytes left, squeeze skip and position), the kept context's metadata and its residency
       and key compares; the padding job of a lane's later start, the squeeze command and the
       save/restore fields
   * - ``hce_cluster_dec``
     - job decode: lane rule, functions of the build (``FEATURES``), session part, start
       descriptors of the sequencer, padding unit and chain and tree sequencer
   * - ``hce_cluster_kill``
     - kill events of both lanes and their status priority
   * - ``hce_cluster_key``
     - key-store port: ACQUIRE, FETCH and RELEASE of both lanes from one request register,
       answers, key beats to the padding unit, zeroize and key-ECC kills
   * - ``hce_cluster_status``
     - per-lane STATUS registers, the parity-retry rule and the parity event
   * - ``hce_cluster_mid``
     - midstate check of PASS_INIT_MID passes: reload from the context store, or the
       STATE_PARITY end, and the midstate event
   * - ``hce_cluster_issue``
     - core-command register and grant (lane commands, paired CORE_INITs with ``mid``,
       lockstep CORE_BLOCK, the join rule of CHAIN/TREE passes), squeeze command register and
       order, block-order record, clear
       bookkeeping and the padding holds
   * - ``hce_cts_chain``, ``hce_cts_tree``
     - chain sequencer of a lane and tree sequencer of lane 0, with lane 1's pass, message
       and feedback channels for a paired tree (see their pages)
   * - ``hce_cluster_ctx``
     - save/restore engine: context-store requests and responses, state, byte count and
       partial-block words between the store, the core and the padding unit
   * - ``hce_cluster_pkg``
     - payloads between sequencer, padding unit and controller
   * - ``hce_core``, ``hce_squeeze``
     - unified core and squeeze unit (see :doc:`core` and :doc:`squeeze`; the squeeze unit is
       instantiated in ``hce_cluster_sqz``)
   * - ``hce_sampler``, ``hce_sampler_pack``
     - rejection sampler of SAMPLE jobs, between the squeeze unit and the output mux, in
       ``hce_cluster_sqz`` (see :doc:`sampler`)

Parameters: ``CORE_ID`` (0..3, the core field of the read streams) and ``AXI_DATA_W`` (64 or
128), both checked at elaboration; ``FEATURES`` (default ``HCE_FEATURES``): a job whose
function has its ``FEAT_HMAC``, ``FEAT_KMAC``, ``FEAT_CHAIN``, ``FEAT_TREE`` or
``FEAT_SAMPLE`` bit clear ends ST_UNSUPPORTED, as REG_FEATURE tells software (``hce_eng_top`` keeps the default, which sets
all four bits, so every cluster of this build runs HMAC, KMAC, CHAIN and TREE jobs);
``STACK_ENTRIES`` (64): the tree sequencer's
node stack (checked there). ``SHA2_ROUNDS_PER_CYCLE`` (1 or 2, default 1) is passed to the core
(see :doc:`core`); the core's ports are the same for both values and the sequencer, padding unit
and squeeze unit are unchanged: with two rounds per cycle the padding unit still fills the block
buffer while a block runs (36 cycles per SHA-224/256 block pair, 44 per SHA-512 block), as
``make -C dv/unit/cluster perf SHA2_RPC=2`` shows at 128-bit read data (36.06 eclk per two
SHA-256 blocks, 44.00 per SHA-512 block, 36.00 per single-lane SHA-256 block).

Module sizes (lines of logic, comments and blank lines not counted): ``hce_cluster`` 546,
``hce_cluster_ctrl`` 494, ``hce_cluster_state`` 279, ``hce_cluster_lanes`` 257,
``hce_cts_tree`` 635. The cluster controller's instance path is
``u_cluster.u_lanes.{u_ctrl,u_issue,u_ctx}`` (layout units ``cl_ctrl``, ``cl_issue``,
``cl_ctx`` in ``syn/pnr/units.txt``); every other submodule keeps its path.

Not built (module split):

* ``hce_cluster`` is above the aim of about 500 lines of logic (546; the split rule's limit is
  about 600): what is left is its port list, the channel declarations the bound cluster checker
  reads by name, the idle clock gate's terms and the instances;
* ``hce_cts_tree`` (635 lines of logic) is not split;
* ``hce_cluster_cts`` keeps two instance port lists, one for ``hce_cts_tree`` (one tree
  context) and one for ``hce_cts_tree_dual`` (``TREE_JOBS`` = 2): the two modules' ports differ
  (per-lane read commands and sequencer words, ``cts_ctrl_end1_o``, the one-context output and
  spill-sequence ports), so one list needs ``hce_cts_tree_dual`` to take one context as well,
  which moves the tree sequencer's six layout-unit paths and a top-level probe.

Interface
---------

.. list-table::
   :header-rows: 1

   * - Ports
     - Behaviour
   * - ``job_valid_i``, ``job_ready_o``, ``job_i``
     - ``hce_core_job_t``; ``job_i.lane`` selects the lane of a SHA-224/256 job. Ready while
       the lane is idle and the other lane is idle or runs SHA-224/256 (and the job is
       SHA-224/256); 64-bit and Keccak jobs run on lane 0 and need both lanes idle. Ready
       depends on the offered job's algorithm and lane.
   * - ``lane_busy_o``, ``lane_sha256_o``
     - lane has a job (from acceptance until its STATUS word is in the output path) / that
       job is SHA-224/256.
   * - ``rd_cmd_valid_o``, ``rd_cmd_ready_i``, ``rd_cmd_o``
     - ``hce_rd_cmd_t`` from a register; stream = {CORE_ID, lane}. Per job: the auxiliary
       segment (aux_len0 + aux_len1 bytes) first for cSHAKE with a non-empty N || S, then the
       source; an empty source issues no command. The job's first command is on ``rd_cmd_o``
       in the cycle after acceptance when the register is free and the other lane has no
       command waiting for it.
   * - ``rd_valid_i``, ``rd_ready_o``, ``rd_meta_i``, ``rd_data_i`` (per lane)
     - read beats, bytes packed from byte 0; ``rd_ready_o`` depends on the sequencer's
       flops and the offered beat's side channel (poison, byte count), never on the padding
       unit (2-entry word FIFO per lane).
   * - ``out_valid_o``, ``out_ready_i``, ``out_o``
     - ``hce_out_word_t`` from a register: per job its DATA words, then one STATUS word. The
       first DATA word of a digest is on ``out_o`` three cycles after the core's digest copy
       transfers (squeeze copy register, squeeze output register, output register).
   * - ``abort_i``
     - per lane, a one-cycle pulse: ends the lane's current job with ST_ABORTED.
   * - ``par_evt_o``, ``par_inj_i``, ``par_inj_fired_o``
     - state-bank lane parity event, injection (passed to the core) and its fired pulse (one
       cycle, registered, one cycle after the write that took the flip; the engine registers
       clear their arm bit on it). The event is registered, one record (``uncorr`` set,
       ``corr`` never) per job whose STATUS word is ST_STATE_PARITY or that saw a parity
       report and ended with another error status, two cycles after its STATUS word is
       loaded (lane 0 first when both load together, lane 1 one cycle later); ``addr`` is the
       state-bank lane of the job's first report. A job that ends ST_RETRY reports no event:
       the dispatcher counts the corrected event when it issues the retry.
   * - ``mid_evt_o``, ``mid_inj_i``, ``mid_inj_fired_o``
     - midstate parity event (registered, ``corr`` for a reload, ``uncorr`` for a
       STATE_PARITY end, ``addr`` the midstate word; Midstate check), injection into the
       core's midstate store and its fired pulse (as ``par_inj_*``).
   * - ``ctx_req_valid_o``, ``ctx_req_ready_i``, ``ctx_req_o``, ``ctx_rsp_valid_i``,
       ``ctx_rsp_i``
     - context-store port (``hce_ctx_req_t`` / ``hce_ctx_rsp_t``, see Sessions): requests
       from a 4-entry FIFO, one per cycle; responses without ready, one per READ, in order.
   * - ``key_req_valid_o``, ``key_req_ready_i``, ``key_req_o``, ``key_rsp_valid_i``,
       ``key_rsp_i``, ``key_beat_valid_i``, ``key_beat_ready_o``, ``key_beat_i``,
       ``key_kill_i``
     - key-store port (see Keys): requests from one register, both lanes round-robin; the
       answer without ready, registered; beats to the padding unit by their lane, or taken and
       dropped (a killed lane's, a beat with ``err``); ``key_kill_i`` per lane.
   * - ``tree_limit_i``
     - the core's EREG_TREE_LIMIT field, to the tree sequencer.
   * - ``stack_inj_i``, ``stack_inj_fired_o``, ``stack_evt_o``, ``stack_scrub_i``,
       ``stack_scrub_valid_o``, ``stack_scrub_addr_o``
     - the tree sequencer's node-stack RAS points (``RAM_NODE_STACK``).

Packed-array ports are declared ``[LANES-1:0]`` (lane 0 in the low bits).

Job flow
--------

1. Accept: the controller starts the sequencer of the lane in the accept cycle (a SQUEEZE job
   starts nothing), and the padding unit for a HASH part; an HMAC or KMAC job sends its
   ACQUIRE, a CHAIN, TREE or final HMAC part starts its chain or tree sequencer. A job with an
   operation or flags this build does not run (a function whose FEAT_* bit is clear, the xof
   flag outside KMAC, cSHAKE under HMAC, CHAIN or TREE, an HMAC squeeze part) is accepted under
   the same lane rules and ends ST_UNSUPPORTED with no data and no read. Its STATUS word is
   loaded into the lane's status register in the cycle after acceptance when that register is
   free, so ``lane_busy_o`` can be high for that one cycle only and the lane can accept its
   next job two cycles after the unsupported one (whatever the lane rule of either job).
2. Absorb: CORE_INIT of the lane (lane mask = the lane for SHA-224/256, lane 0 otherwise), then
   CORE_BLOCK commands as blocks become ready in the buffer.
3. Output: per chunk a CORE_DIGEST with its squeeze command (loaded together). Fixed-output
   algorithms have one chunk of min(out_len, digest bytes); XOF has chunks of at most one rate
   block, with CORE_PERMUTE before each chunk after the first (an out_len of 0, which the
   dispatcher never sends, reads as the default length). The squeeze unit holds the copy, so
   the permutation overlaps the previous chunk's drain.
4. CORE_CLEAR (see the clear policy below), then the STATUS word into the lane's own status
   register once the lane's squeeze commands are all done, its sequencer is idle and that
   register is free or being taken.

Commands leave from one register; lane 0's own command (INIT, DIGEST, PERMUTE, CLEAR) goes
first, then lane 1's, then CORE_BLOCK. At most two squeeze commands per lane and four in all
are in flight; a 4-entry FIFO records their lanes in order.

Lane rules. HASH, HMAC and CHAIN jobs of SHA-224/256 take the job's lane and pair (the other
lane idle or running one of them). A SHA-224/256 TREE of fewer than ``TREE_PAIR_LEAVES`` leaves
takes lane 0 and pairs the same way (``lane_sha256_o`` is high for it). A SHA-224/256 TREE of
``TREE_PAIR_LEAVES`` leaves or more takes both lanes with both idle (``hce_cluster_dec``'s
``dec_tree_pair_o``; ``lane_sha256_o`` is low on both lanes while it runs); every other job,
other TREE jobs and KMAC included, takes lane 0 with both lanes idle. With ``TREE_JOBS`` = 2 (``hce_cluster`` parameter;
:doc:`cts_tree`, "Two jobs on one core"; off in both shipped configurations) a small
SHA-224/256 TREE takes the job's lane (``hce_cluster_dec``) and pairs the same way, beside a
small tree too: ``hce_cluster_cts`` instantiates ``hce_cts_tree_dual``, lane 1's start, kill,
sequencer words and commands, pass, message and feedback channels go to tree context 1 for a
tree of its own, and its done, error and idle come from context 1 (a register remembers
whether lane 1's last TREE start was as a paired tree's partner, whose done and idle stay
context 0's); its STATUS word leaves on lane 1 like any lane-1 job. Not built: the lane
release request of the lane control (``ctrl_cts_release_i`` tied low).

Paired tree (lane control). The job is accepted on both lanes in one cycle (``lane_accept``
has both bits, the sequencer, key and padding starts go to lane 0 only); lane 0 owns the job,
lane 1 is its partner (``partner_q``). The tree sequencer's start on lane 1 is its pair flag.
The partner runs the passes offered on its own channel (INIT, the midstate restore on its
first pass, blocks, feedback DIGEST) and starts no sequencer job. Kill events of the two lanes
are joined: either lane's event ends both, the owner's STATUS carries the owner's event, else
the partner's (``kill_req_j``). When the tree sequencer gives lane 1 ``cts_ctrl_done_o[1]``
(the root pass is on lane 0), the partner clears its half and leaves without a STATUS word
(``status_end``). A TREE lane in LS_PASS counts as joining only while ``cts_ctrl_join_i`` says
a pass for it is due (see Join wait).

Padding starts after the accept cycle. The padding unit takes one start per cycle. A lane
starts its padding later (for a MAC part once the key store has answered, for the HMAC outer
pass, for each CHAIN/TREE pass) in the first cycle its padding lane is idle and its last block
captured, lane 0 first; in that cycle ``job_ready_o`` is low for a HASH job (whose start would
collide), so a running lane's start never waits for an accept.

Passes
------

A pass is CORE_INIT, an optional restore, the padding start, the blocks and one DIGEST; the
lane control runs them in order (states START / PASS, ABSORB, OUTPUT):

.. list-table::
   :header-rows: 1

   * - Job
     - Passes
   * - HASH part
     - one: INIT (restore of a session context), padding started at acceptance, output or save
   * - HMAC part
     - after the ACQUIRE answer: INIT, restore (update and last parts, ``key_chk``), padding
       start with ``mac`` = PAD_MAC_IPAD and ``key_len`` of the answer (first part only, with
       FETCH), message from the sequencer. A first or update part saves (with ``key_slot`` and
       the answer's generation). A last part's inner DIGEST squeezes ``alg_digest_bytes`` with
       ``fb`` to the lane's chain sequencer (started with op OP_HMAC at acceptance); then the
       outer pass: INIT from the initial value, FETCH, padding start with PAD_MAC_OPAD, message
       from the chain sequencer (the digest), final DIGEST of ``out_len`` bytes
   * - KMAC part
     - after the ACQUIRE answer: INIT, restore (``key_chk``), padding start with
       PAD_MAC_KMAC, ``s_len`` = aux_len1 and ``key_len`` (first part: the sequencer reads S
       as its auxiliary segment, FETCH before the key block), ``kmac_tail`` with ``kmac_l`` =
       8 out_len (0 with the xof flag) in the final part; output as cSHAKE XOF chunks; KMACXOF
       last and squeeze parts save the squeeze state (KMAC without xof saves none)
   * - CHAIN, TREE
     - the sequencer reads the template (aux_len0 at aux_addr, ``to_cts``, no source read; the
       tree sequencer reads the leaves itself); per pass descriptor taken from
       ``cts_ctrl_pass_o``: INIT (``mid`` for PASS_INIT_MID, SHA-2 and Keccak), the midstate
       restore for PASS_INIT_RESTORE (``hce_ctx_lane_req_t.mid``, op OP_HASH; it also writes
       the core's midstate store), padding start (``rebase``
       for PASS_INIT_MID, message from the chain or tree sequencer), blocks, one DIGEST: ``fb``
       with ``fb_bytes`` before the last pass, the job's output chunks in the last. A
       SHA-224/256 CHAIN: pass 0 as above without its DIGEST (``bb_fb``); every later pass
       (``bb_patch``) is INIT with ``mid`` (the core patches the block buffer from H) and one
       CORE_BLOCK, no padding start and no DIGEST before the last pass. No CORE_CLEAR
       between passes; the job clears after its last pass. A one-leaf TREE takes no pass: the
       tree sequencer sends the root (``cts_ctrl_done_o``) and the job ends without a core
       command

The STATUS word also waits for the lane's key port (no request pending, no answer due, no
FETCH beat outstanding, the hold released) and for the chain or tree sequencer of a job that
used one (``cts_ctrl_idle_o``); ``ctrl_cts_kill_i`` pulses at a kill and at the STATUS load.

Keys
----

Each HMAC or KMAC part sends ACQUIRE (slot, op, alg) at acceptance; the lane waits for the
answer before its CORE_INIT. A non-OK answer ends the job with that status (KEY_EMPTY,
KEY_POLICY, KEY_ZEROIZED) before any core command: no DATA word, no FETCH, no RELEASE. With
ST_OK the lane holds the slot until its last output DIGEST is granted (a part with output) or
it enters the STATUS state (first and update parts, after the save), then sends RELEASE; a
kill also ends the hold: RELEASE once the answer is in (an OK answer that arrives after an
abort is released) and the lane's FETCH beats have passed. FETCH goes in the cycle of the
padding start of the ipad and opad blocks; a KMAC lane's FETCH waits for the padding unit's
``pad_key_due_o`` (its first group, N and S, is filling its last block), so the key's beats and
the store's stream of the slot do not wait while the customization string is read; a second
FETCH of the lane waits for the first one's last beat. ``key_kill_i`` of a holding lane before the end of its hold is a
kill with ST_KEY_ZEROIZED, a beat with ``err`` a kill with ST_KEY_ECC (both registered, one
cycle). Requests leave from one register: a lane with a request takes it round-robin with the
other lane. A resident MAC part (``ctx_resident``) also compares the slot and the answer's
generation with the kept context's (CTX_INVALID on a mismatch).

Key beats pass a two-entry beat buffer (registered valid, data and ready on both sides, so the
key store's beat FIFO and the padding unit's counters are in different timing paths; one
cycle of latency; full rate) to the padding unit's key port with their lane; the beats of a
killed lane and a beat with ``err`` are taken at the buffer head and dropped, so a flushed
padding lane never stalls the key store. A buffer entry is zeroed in the edge its beat leaves.

Sessions
--------

A job's flags select its part of a session (``hce_core_job_t.flags``; squeeze wins over the
others, and first + last without squeeze is a one-shot job that neither reads nor writes a
context):

.. list-table::
   :header-rows: 1

   * - Part
     - Sequence
   * - first, not last
     - CORE_INIT, absorb the source (a cSHAKE prefix N || S belongs to this part only), save
       the absorb state; STATUS ST_OK, no DATA word
   * - update (no flag)
     - CORE_INIT, restore, absorb, save; no DATA word
   * - last, not first
     - CORE_INIT, restore, absorb, pad, output ``out_len`` bytes; a fixed-output algorithm
       saves nothing and clears; an XOF (SHAKE, cSHAKE) saves its squeeze state
   * - squeeze
     - CORE_INIT, restore a squeeze-phase context, output ``out_len`` bytes of the XOF stream
       from ``sqz_pos`` (CORE_PERMUTE first when ``sqz_pos`` equals the rate; else the first
       DIGEST's squeeze command skips ``sqz_pos`` bytes and outputs at most rate - sqz_pos),
       save the new squeeze state. No read command.

With ``ctx_resident`` set the lane skips CORE_INIT and the restore and continues from what it
kept; the restore checks below are made against the lane's kept metadata (algorithm,
operation, phase, and the slot it was saved to: a resident job naming another slot ends
ST_CTX_INVALID, detail = the job's slot, without reading the store). The kept metadata is valid
from the save until a job is accepted that uses a half it holds: the lane's own next job, a
64-bit or Keccak job on either lane, and, when the kept context is 64-bit or Keccak (both
halves), a SHA-224/256 job on the other lane; a resident job after that ends ST_CTX_INVALID
(the dispatcher's residency record rules this out; the check is defence in depth). Any chunk
size works, zero-length and partial blocks included: the
padding unit absorbs whole blocks only and keeps the bytes of the last partial block.

Slot layout (``CTX_W_*`` in ``hce_pkg``; slot = ``ctx_slot[5:0]``):

.. list-table::
   :header-rows: 1

   * - Words
     - Content
   * - 0 (``CTX_W_META``)
     - ``hce_ctx_meta_t``: alg, op, flags bit 0 squeeze phase, flags bit 1 plain cSHAKE
       (empty N and S: suffix 0x1F in the last part), part_bytes (absorb phase), sqz_pos
       (squeeze phase, 1..rate), key_slot and key_gen 0
   * - 1, 2
     - 128-bit byte count of the padding unit (prefix and message bytes), low word first
   * - 3..10 / 3..27
     - SHA-2: H0..H7 (SHA-224/256: the lane's 32-bit word in bits 31:0, bits 63:32 zero, so
       a context moves between lanes); Keccak: lanes 0..24
   * - 28 ..
     - partial-block words, ceil(part_bytes / 8) of them (absorb phase only): word k holds
       bytes 8k..8k+7 of the partial block in message order (byte 8k in bits 7:0, whatever
       the algorithm), bytes at and above part_bytes zero

Partial block. The padding unit's message path goes through the lane's byte packer, so a
message continues at any byte offset: pad words 0..w-1 of the partial block (w = part_bytes
/ 8) sit in the core's block buffer (in the buffer format of the algorithm) and the last
part_bytes mod 8 bytes in the packer. A save reads the buffer words through the core's save
port (``st_rd_bb_i``: a block-buffer word, or a SHA-224/256 schedule-word pair of one half)
and converts them to message order, and takes the packer bytes from the padding unit; a
restore writes words 0..w-1 through the padding unit's stage 2 (which converts them to the
buffer format) and loads the packer, the word index and the byte count.

Save order: (Keccak) a parity check of the state lanes in one cycle (``st_chk_i``: lanes
0..20 and 21..24 after a block; only 21..24 after a digest copy, which checked 0..20), then
the state words (3..), the partial-block words (28..), the byte count (1, 2) and last the
metadata word with ``set_valid``. A parity error from the check kills the job two cycles
later, before the first WRITE, so a retried or failed job never writes the slot. From the
first WRITE on the save is not stopped: an abort after it is ignored and the job ends ST_OK
after its metadata write is accepted (the slot would otherwise hold a mix of two contexts).
The STATUS word follows the accepted metadata write; non-final parts have no DATA word. A
squeeze-phase save (XOF last or squeeze part) starts once the part's output has drained, so an
abort during the output still ends the part ABORTED with nothing saved.

Restore order: READ of words 0, 1, 2, the state words, then (once the metadata response is in)
the partial-block words. Responses are registered and applied in order: metadata checked,
byte count to the padding unit, state words to the core's ``st_wr`` port (after the job's
CORE_INIT), partial-block words to the padding unit, and last the packer bytes, the word
index and the cSHAKE suffix. The lane's padding is held from acceptance until the restore is
complete, so the sequencer's read data waits in its FIFO.

Status rules of a restore: the metadata word with ``slot_valid`` clear, another ``alg`` or
``op``, the wrong phase (a squeeze job on an absorb-phase context, an update or last part on a
squeeze-phase context), part_bytes not below the block size (absorb phase) or sqz_pos outside
1..rate (squeeze phase) ends the job ST_CTX_INVALID;
a response with ``uncorr`` ends it ST_CTX_ECC (detail = slot for both, no DATA word). The
first failure in response order sets the status; no READ is issued after it, the outstanding
responses are taken and dropped, nothing more is written, and the lane clears.

Port and timing. One engine per cluster serves one lane at a time (lane requests taken
round-robin) and holds the core (``ctx_core_req_o``: the command issue grants no core command)
only while it uses the core's save or restore port. A save asks for the core at its start,
begins once the core is idle (no command running, queued or in the register) and lets it go
once its last state or block-buffer read has been formatted; its packer, count and metadata
WRITEs and their wait for the store run beside the other lane's commands. A restore issues its
metadata and count READs at once, asks for the core when its state READs are next, issues them
once the core is idle and lets the core go when the last state word is written (or it stops at
a failure or a kill); the partial-block and packer words go to the padding unit afterwards,
beside the other lane's commands. So the other lane's next command waits for the core part of
a save or restore only: ``test_sr_hold`` (``make -C dv/unit/cluster_ctx``, random core drain
of 0 to 6 cycles, store model with 4 cycles of delay and 80 % ready) measured the core held 10
to 12 of 18 to 22 cycles of a SHA-256 save and 21 to 22 of 34 to 35 of a restore, 14 of 24 and
24 of 33 for SHA-512, 38 of 48 and 39 of 48 for SHA3-256 (before: the whole operation). At the
top level, ``test_ctx_dual_lane`` (``make -C dv/top perf``; interleaved SHA-256 sessions over
both lanes, every part restored and saved) measured, before and after the change: Secure-boot
(4 sessions, 24 parts, one core) 178.1 and 176.0 eclk per part; Datacenter-RoT (18 sessions,
108 parts, 4 cores) 46.5 and 47.2 eclk per part (185.8 and 188.7 per part per core). The
figure does not improve: the core the engine now leaves earlier is taken by the other lane's
single-lane blocks, so fewer blocks run paired (pairing rate 31.0 % before, 20.7 % after at
Datacenter-RoT; 19.2 % and 11.5 % at Secure-boot), and a part's latency is dominated by its
source read and the store's word rate, not by the core wait. Requests leave from a 4-entry FIFO at one word per cycle; a core
read is registered in the core (one cycle) and formatted in the next cycle, so every path is
a register-to-register stage. A save of a SHA-256 context with an empty partial block is 11
WRITEs (8 state, 2 count, metadata), Keccak 28 plus the partial words and the check cycle. A
restore issues its reads back to back and applies each response one cycle after it arrives.

Kill during a save or restore. The engine lets the core go in the cycle after the kill, so
the lane's CORE_CLEAR, its STATUS word and the acceptance of its next job can all come while a
killed restore still waits for READ responses (the READs already in the FIFO are sent and
answered). The lane's kill input drops at that acceptance; the engine therefore keeps the kill
until the operation ends: no response after the kill is applied (no state word into the core,
no count, partial-block or packer word into the padding unit) and the operation ends without
a done pulse. The next job's restore request waits until the engine is idle and is then served
as a new operation; a done pulse of the killed one would otherwise reach the new job in
LS_ABSORB, which would take it for the end of its own restore and hash from the CORE_INIT
state. ``test_cluster_session_abort`` (``make -C dv/unit/cluster``) aborts session parts at
random cycles, restores included, and resubmits each aborted part at once.

Residency. A job that saved its context ends without CORE_CLEAR: the lane keeps its state
bank halves, H, the block-buffer half, the padding unit's byte count, word index, packer and
suffix, and the controller the context's metadata (alg, op, phase, sqz_pos, plain cSHAKE),
until the lane's next job. Every other job clears as before.

Lockstep and joining
--------------------

A lane is absorbing from its CORE_INIT until its final block is issued. CORE_BLOCK issues with
the lane mask of the ready lanes when every absorbing lane is ready, or, when only some are,
once the core is idle (not busy, no command in the register, none accepted in the previous
cycle). So two SHA-224/256 jobs run in lockstep while both have blocks; when one finishes the
other continues alone (its own lane mask), and a lane whose job starts later joins at the next
block boundary. A lane that waits for read data never blocks the other beyond an idle core.
A record of the lane masks of issued blocks (one entry per lane at most) turns each
``bb_taken_o`` into the padding unit's per-lane take.

Measured in simulation with the core (4 KiB messages, no stalls): two SHA-256 jobs of equal
length stay in lockstep for every block, 68 eclk per block pair.

Join rule. A lane that runs CHAIN/TREE passes is in the lockstep set also between two passes
and before the HMAC outer pass (``lane_joining``; a TREE lane between passes only while the
tree sequencer has a pass due for it, ``cts_ctrl_join_i``, so the other lane's blocks of a
tree's single-lane stretches, such as the fold, do not wait): its next block comes once its pass has
started (and, for passes with a message, its feedback, the chain sequencer's message and its
padding are through). The rule is on lane state, with no time-out: when every ready lane runs
CHAIN/TREE passes (``lane_waits``), its block waits, with the core idle, while the partner lane
runs a CHAIN/TREE pass whose block is still to come (joining between passes, or absorbing its
pass with the block not yet ready). A lane of a HASH or HMAC job never holds a block, and a
HASH job's block never waits: a CHAIN lane never idles for a HASH lane. Every such wait ends,
since the partner's pass needs nothing from the waiting lane (its restore needs the core
idle, its padding, pass descriptor and feedback need nothing of the core). A TREE pass pairs
under the same rule (``lane_waits`` is set for CHAIN and TREE jobs alike); the tree sequencer's
pairing keeps the issue unit's ports as they are.

Paired CORE_INIT. Two SHA-224/256 CORE_INITs with ``mid``, one per lane, requested in the same
cycle go as one command with lane mask 2'b11 (each half loads its own M and applies its own
block-buffer patch), so a paired chain step spends one cycle on its CORE_INITs.

Chain step budget. A SHA-224/256 CHAIN step after the first is CORE_INIT (``mid``, with the
core's block-buffer patch from H, see :doc:`cts_chain`) and one CORE_BLOCK: no padding start,
no DIGEST. The lane takes the step's pass (a ``bb_patch`` pass) without a padding start once
its previous block was captured; the CORE_INIT is queued behind the running block, the block is
ready once the CORE_INIT is granted (``lane_bb_patch``), and a ``bb_fb`` pass goes from its
block grant straight to the next pass. Per paired step: 66 (load, pre-add, 64 rounds) + 4
(chaining update) + 1 (the two lanes' CORE_INITs as one command; 2 when they are requested in
different cycles) = 71 eclk, against the 83 eclk that the top-level target (16 chains of 15
steps in 2,500 eclk on 8 lanes) allows. The budget was set at 72 (two CORE_INITs) before the
RTL; the paired CORE_INIT took one cycle off.

SHA-384/512 and Keccak CHAIN steps after the first take the same sequence on lane 0 (the job
owns the core): a ``bb_patch`` pass, CORE_INIT (``mid``; the core patches the block buffer
from H0..H7 or from state lanes 0..7) and one CORE_BLOCK. Per step: SHA-384/512 82 (load,
pre-add, 80 rounds) + 4 (chaining update) + 1 (CORE_INIT) = 87 eclk against the issue's 92;
Keccak 24 (absorb with round 0, rounds 1..23) + 1 (CORE_INIT) = 25 eclk against 32 (the Keccak
CORE_BLOCK starts in the cycle after the CORE_INIT: the mode is already Keccak). The lane takes
the next pass once the block is captured, so the CORE_INIT and the CORE_BLOCK wait in the core's
command queue and issue register while the block runs; no cycle of the pass take, the midstate
check or the grant is on the step's path.

``make -C dv/unit/cluster`` (``test_cluster_chain``) measures two SHA-256 chains of 15 steps on
one core, from the accept to the last STATUS word divided by 15 (so the first step's template
read, midstate restore and padding and the last step's output are in it): see Verification for
the figure. The two perf chains' template length, counter and feedback offsets are drawn from
the bench's random stream after the earlier tests, so they, and the figure, move whenever an
RTL change moves a cycle; the top-level test_chain_perf has a fixed workload.

Midstate check
--------------

Only the first pass of a CHAIN or TREE job reads its midstate from the context store
(PASS_INIT_RESTORE); every later pass (PASS_INIT_MID, SHA-2 and Keccak) starts from the core's
midstate store with CORE_INIT alone, so a job reads the store's slot once (one metadata, two
count and 8 or 25 state READs). A reload adds one such restore. A SHA-384/512 or Keccak CHAIN
job whose midstate the core kept from an earlier job (Kept midstate, below) reads none.

Padding during a midstate restore. The lane control holds the padding lane for the whole
midstate restore (``lane_pad_wait_o`` until the restore's done pulse). Releasing it once the
byte-count words were written let the padding unit write a lane half whose block the core had
not yet captured (the bound checker's ``a_no_write_ready`` on a SHA-256 tree's pass, on a paired
SHA-256 chain's lane 1 and on SHA-384/512 and Keccak chains); the cause is not traced, and the
save/restore engine has no count-written output.

Kept midstate. ``hce_cluster_midtag`` keeps a tag (valid, slot, algorithm) of the midstate in
the core's midstate store and in lane 0's padding count base. It is set when lane 0's restore
of a SHA-384/512 or Keccak CHAIN midstate ends OK, and cleared by the accept of any job that is
not a CHAIN job of the same slot and algorithm, by a kill of lane 0's job and by reset. Such a
CHAIN job that ends normally sends its CORE_CLEAR with ``mid`` set: the core zeroes the state
bank, H, the h + K + W register and the block buffer, and keeps the midstate store. The next
CHAIN job of the same slot and algorithm that the dispatcher marks ``ctx_resident`` (it found
the slot's record on this core: no job that may write the slot was issued since, the slot was
not invalidated and its valid bit is set; Dispatcher, Residency) and whose tag matches starts
with ``mid_kept`` in its chain job: its pass 0 is PASS_INIT_MID (CORE_INIT with ``mid``, the
padding start with ``rebase`` from the kept base), with no context-store READ. A job that the
dispatcher marks resident but whose tag does not match restores as before. The pass's midstate
check below applies to pass 0 as to every PASS_INIT_MID pass: a flipped bit of the kept store
reloads it from the context store (one corrected event), two groups or a repeat end the job
ST_STATE_PARITY. The kept store is the slot's midstate, which any job on the slot may read;
SHA-224/256 CHAIN jobs (paired lanes, their halves of the store) and TREE jobs do not keep it.

Release of the kept midstate. A kept store is zeroed once nothing may use it any more, as every
other job's CORE_CLEAR zeroes its halves (Clear policy). ``hce_cluster_midtag`` marks the store
held from the grant of lane 0's CORE_CLEAR with ``mid`` until a CORE_CLEAR without ``mid`` of
both halves is granted. While it is held:

* an offered job that is not a CHAIN job of the tag's slot and algorithm (or any job once the
  tag is cleared by a kill) is not accepted (``job_ready_o`` low); with both lanes idle lane 0
  sends a release CORE_CLEAR (lane mask 2'b11, ``mid`` clear: state bank, H, h + K + W,
  block buffer and the midstate store zeroed) and the tag is cleared at its grant; the job is
  accepted from the next cycle and its padding writes wait for the clear as after any clear
  (eviction: a few cycles on that job only);
* with both lanes idle and no job offered for ``MID_RELEASE_IDLE`` (256) cycles, the same
  release CORE_CLEAR is sent (the job ended without a successor): a successor offered later
  restores its midstate from the context store;
* the cluster does not gate its clock (Idle clock gating), so that the idle count runs.

A CHAIN job of the tag's slot and algorithm offered while the store is held is accepted as
before and starts from the store when the dispatcher marks it resident.

When a lane would take a PASS_INIT_MID descriptor (``hce_cluster_mid``), it looks at the core's
registered midstate parity report of the lane (core page, Midstate):

* clean: the pass runs as offered;
* one group in error and no reload yet in this job: the lane takes the pass as
  PASS_INIT_RESTORE: CORE_INIT without ``mid``, the padding start without ``rebase``, then the
  midstate restore from the context store, which rewrites the midstate store, the state and
  the padding lane's count. Nothing of the step had started, so the step runs once, from the
  reloaded midstate. ``mid_evt_o`` sends one ``corr`` event (address: the word in error),
  counted in CORR_CNT[RAM_MIDSTATE];
  A ``bb_patch`` pass (a CHAIN step after the first, direct feedback) reloads the same way:
  its CORE_INIT, without ``mid``, still applies the block-buffer patch from H or the Keccak
  state lanes (the previous step's output) in its start cycle, and the restore writes H, the
  state and the midstate store only after the CORE_INIT ran (the save/restore engine takes the
  core only once it is idle), so the step's feedback survives the reload;
* two or more groups in error, or a second midstate error in the same job (one reload was
  already spent): the lane does not take the pass; the job ends ST_STATE_PARITY (kill priority
  of a restore failure; never ST_RETRY, whatever the parity-retry rule counts), detail bits
  1:0 the halves in error, bits 12:8 the lowest word in error, bit 14 (``DET_PAR_MID_BIT``)
  set: the midstate, not the state bank. ``mid_evt_o`` sends one ``uncorr`` event. The
  completion's error-log record names RAM_MIDSTATE with the word as its address.

The report is read in the cycle the pass is taken; the midstate changes only in the lane's own
restore and CORE_CLEAR, both done before that cycle. An upset between the check and the
CORE_INIT's read reaches the state bank with the stored parity bit and is reported by the
bank's lane parity on the step's first read of that lane: the state-bank parity rule applies
(one group: ST_RETRY, the dispatcher runs the job again). The events of the two lanes leave
``mid_evt_o`` lane 0 first, one per cycle.

Kills: abort, poison, parity
----------------------------

Abort (``abort_i``), poison (the sequencer saw a poisoned beat) and a state-bank parity error
reported for the lane are registered: an event in cycle t acts in cycle t+1. It ends the
lane's job if the job's STATUS word is not yet loaded by then (``lane_busy_o`` falls in the
cycle after the load); after the job's last DATA word the event only changes the status, and
an event that acts in the cycle the STATUS word is loaded is too late and changes nothing. An
abort in the cycle a lane accepts a job ends that job (the lane had no other job then:
``lane_busy_o`` was low). A job whose save has offered its first WRITE, or whose save is
complete, is past every kill: it ends ST_OK (see Sessions). The kill term has no input from
the output channel, so
``out_ready_i`` never reaches the padding unit, the sequencer or the core. The first event
sets the status; events of one cycle by priority parity, restore, chain/tree sequencer, key,
poison, abort:

.. list-table::
   :header-rows: 1

   * - Event
     - Status
     - Detail
   * - abort
     - ST_ABORTED
     - 0
   * - poison, ``bus_err`` = 1 / 0
     - ST_DATA_BUS / ST_DATA_ECC
     - 0
   * - parity
     - ST_RETRY or ST_STATE_PARITY (parity-retry rule below)
     - bits 1:0 the 32-bit halves in error (all reports of the attempt), bits 12:8 the
       state-bank lane of the first report, bit 15 set when the attempt saw exactly one
       report of one parity group
   * - restore failure
     - ST_CTX_INVALID / ST_CTX_ECC
     - the context slot
   * - midstate parity (Midstate check)
     - ST_STATE_PARITY
     - bits 1:0 halves, bits 12:8 midstate word, bit 14 set
   * - chain or tree sequencer error
     - its status (ST_STACK_ECC)
     - its detail (node-stack word address)
   * - key answer not OK; ``key_kill_i`` while holding; key beat with ``err``
     - the answer's status; ST_KEY_ZEROIZED; ST_KEY_ECC
     - 0

Parity-retry rule. The lane counts the parity reports of its attempt from acceptance until its
STATUS word is loaded, including reports that arrive after the kill. At the load: an attempt
with ``job.retry`` clear and exactly one report of one group ends ST_RETRY (no parity event;
the write DMA rewinds the job's output and the dispatcher runs it again with ``retry`` set);
every other attempt that saw a report ends ST_STATE_PARITY, or keeps the status of an earlier
kill (abort, poison, restore failure), and sends one ``par_evt_o`` record with ``uncorr``.
The core reports each stored upset once (core page, "Lane parity"): when an XOF output spans
more than one rate block, the digest copy and the round 0 of the CORE_PERMUTE queued behind it
both read the held lanes before the kill reaches the core, and count as one report
(``test_cluster_retry`` runs SHAKE128 with one and four output blocks, SHAKE256 with three).

A kill flushes the lane in the padding unit, makes the sequencer stop issuing and drain every
remaining beat of the commands it issued, pulses the core's ``abort_i`` for the lane (the core
then drops the lane's chaining updates and parity reports until the lane's next CORE_INIT, so a
block of the killed job still queued or running in the core neither changes H nor ends the
lane's next job), stops the lane's output commands and drops the DATA words of its squeeze
commands still in flight from the kill cycle on (the output register never offers them): after
``abort_i`` at most two DATA words of the job transfer, the one on ``out_o`` and the one loaded
in that cycle. The lane then clears (if it was initialized) and sends its STATUS word. Poison is
always seen before output (a poisoned beat is never forwarded, so the final block can not be
written), so a poisoned job has no DATA words. The other lane's job is untouched: its blocks,
digests and status are those of a run without the event. In 64-bit modes both halves belong to
lane 0's job.

A parity error found on the state read of a digest copy (Keccak) must end the job before its
first DATA word: the report reaches the controller's event register two cycles after the copy
transfers (core report register, event register), and the kill term, combinational from that
register, drops the lane's squeeze words from that cycle on. The squeeze unit offers its first
word of that copy in the same cycle, two cycles after the transfer (copy register, output
register), so that word is dropped and never reaches the output register. A shorter squeeze
path, or another register on the report path, would let a word of a corrupted digest out.

SAMPLE jobs
-----------

A SAMPLE job (FEAT_SAMPLE) runs as a one-shot SHAKE128 or SHAKE256 HASH job on lane 0 with
both lanes idle (the Keccak lane rule): the decode starts the sequencer (the seed is the
source) and the padding unit in the accept cycle, the lane absorbs the seed and enters the
output state with an unbounded output length, so every DIGEST is a whole rate block
(``skip`` 0, ``nbytes`` = rate) with a CORE_PERMUTE before every chunk after the first. A
SAMPLE job whose algorithm or flags this build does not run ends ST_UNSUPPORTED like any other
(the queue manager's decode lets none through).

Where the sampler sits: ``hce_cluster`` starts the sampler (``start_i``, with the job's id
and ``params``) in the accept cycle of a SAMPLE job and ends it (``end_i``) when lane 0's
STATUS word is loaded into the output register. While it is active, the squeeze unit's words
go to the sampler (the squeeze unit's ``out_ready_i`` is the sampler's ``in_ready_o``) and the
sampler's words take the squeeze words' place at the output mux (``out_fb_o`` low, lane 0), so
the output register, its burst rule and the kill drop treat them as squeeze words.

Stop: the sampler's ``full_o`` (N kept, registered) goes to the controller as
``smp_ctrl_full_i``. In LS_OUTPUT the lane then requests no further PERMUTE or DIGEST
(``lane_req_o`` low, so nothing is granted in that cycle) and goes to LS_CLEAR. A command
granted before (at most one PERMUTE and one DIGEST, and at most two squeeze commands in
flight) runs to its end; its words are taken and dropped by the sampler, so the squeeze unit
and the core drain normally. The STATUS word waits, beside the usual conditions, for the
sampler's ``idle_o`` (its last coefficient word has left; ANDed into lane 0's
``lane_sqz_idle``), so it follows the job's last DATA word.

Kill: ``kill_i`` of the sampler is lane 0's ``lane_kill_o`` (the kill event and the kill
state). The sampler masks its output word in the kill cycle and drops everything held, so the
kill rule above (at most two DATA words after ``abort_i``) applies to SAMPLE jobs unchanged
and the words written are a prefix of the job's output. A parity retry restarts the job from
its accept (the write DMA rewinds its output).

Edits for SAMPLE outside the sampler, each a delimited block: ``hce_cluster_dec`` (SAMPLE
decode: supported, padding start, unbounded output length), ``hce_cluster_ctrl``
(``smp_ctrl_full_i``: the LS_OUTPUT request gate and the LS_OUTPUT to LS_CLEAR step) and
``hce_cluster`` (the sampler instance, the squeeze/sampler select and the idle term).

Clear policy
------------

Every job that reached its CORE_INIT ends with a CORE_CLEAR of its own halves, except a job
that saved its context (residency, see Sessions); a SHA-384/512 or Keccak CHAIN job that ends
normally sends its clear with ``mid`` set, which keeps the midstate store until its release
(Kept midstate, Release of the kept midstate): lane
mask
2'b11 for a 64-bit or Keccak job, the lane's bit for a SHA-224/256 job. The core zeroes only
those halves of the state bank, H, the h + K + W register and the block buffer, so a
SHA-224/256 job that ends beside a running one leaves no state behind and the running job is
untouched (its clear runs between two of the other lane's blocks). While a CORE_CLEAR is
pending, in the command register or in the core's one-entry queue (it has started once the
core accepts the next command, or the core is idle), the padding unit holds the halves it
zeroes, so no block word of a following job is lost. The lane that sends the clear has ended
its job, so nothing of its own is in the padding unit then.

Output
------

The output register takes a squeeze DATA word, a word of the tree sequencer (spill bursts,
the one-leaf root) or a STATUS word from one of the controller's two status registers (one
per lane); a one-hot select. Squeeze words of ``fb`` commands go to the chain or tree
sequencer of their lane (``out_lane_o``) and never to the output register; the words of a
killed lane's squeeze commands (feedback words included) are dropped. The tree sequencer's
words are never dropped: a spill burst it has started after a kill is passed whole, so the
core's spill count and the write DMA's ``spill_done_cnt`` stay equal, and the job's STATUS
word, which waits for ``cts_ctrl_idle_o``, follows it. An open arbiter burst (DATA words up
to ``burst_end``) is continued only by words of the same job and source (squeeze or tree
sequencer) or closed by that job's STATUS word, so two jobs or sources never interleave inside
a burst; a STATUS word goes first when both are offered (lane 0's first when both lanes' are).
``burst_end`` is set on STATUS words.

A burst stays open after a kill: the drop removes the killed job's remaining DATA words,
including the one with ``burst_end``. Its STATUS word closes it, and nothing else can: the
lane loads that word into its own register (the other lane's STATUS word may wait in the other
register beside it, refused while the burst is open), and the output arbiter stays locked on
the cluster until then. The burst's job is the one at the head of the squeeze order, so no
other job's word is due first. Poison always comes before output and opens no burst; an abort
or parity error of either lane at any point (before, inside or after the lane's burst, or in
the cycle its last word is taken) leaves either a closed burst or one that the lane's own
STATUS word closes. The other lane's DATA and STATUS words are never changed: they wait while
the killed job's burst is open and follow it.

Sequencer
---------

Per lane, a start loads the segment flags (auxiliary, source) and the job; the shared command
register takes the lanes round-robin, and a start competes in its own cycle with the segment
and job from the start itself, so its first command can load the register at once. Each lane counts
the commands it issued and the last beats it received. A 128-bit beat is cut into its lower and
upper word (upper only when the beat holds more than 8 bytes); bytes above the count are zeroed. A
poisoned beat is accepted and not
forwarded; the lane reports poison once and drains (accepts and drops every beat, pops its
word FIFO) until the last beat of every issued command is in. A word already offered to a
full FIFO stays offered until taken, then is dropped by the drain, so the FIFO handshake is
kept. Idle: no command to issue, every issued command's last beat in, no word buffered.

Idle clock gating
-----------------

``hce_cluster_cg`` gates the clock of every unit of the cluster (``clk_cl``) through
``hce_tech_clkgate`` (the library's integrated clock-gating cell in the ASAP7 flows,
``rtl/tech/asap7``; a latch and an AND gate in the generic model) while the cluster is idle and
no input event needs the coming edge. ``hce_cluster_cg`` itself, the bound checker and nothing
else run on the free-running ``clk_i``.

* Idle (``cg_idle``): no job on either lane (``lane_busy_o`` zero); the sequencer, padding unit,
  chain and tree sequencers, key port, squeeze path and lane control idle; the core drained; the
  save/restore engine in its idle state with no request buffered, offered or answered
  (``hce_cluster_ctx`` ``idle_o``); no read, key or context request offered; the output register
  empty; the node stack swept after reset (``hce_cts_tree`` ``stack_init_done_o``); no kept
  midstate held (``hce_cluster_midtag``: its release clear has run, Kept midstate).
* Wake (``cg_wake``, combinational): a job offer (``job_valid_i``), an abort, a key kill, a read
  beat, a context or key response or a key beat. Node-stack scrubbing enabled
  (``stack_scrub_i.enable``) keeps the clock running: the scrubber's interval timer and its
  reads run on the cluster clock, so a scrubbing cluster is never gated. An armed state-bank,
  midstate or node-stack injection keeps the clock running while the arm is high and for one
  cycle after it falls, so the armed unit sees the arm rise and fall (its fire-once flag clears
  on the falling arm).
* Enable: ``disable || reset || first cycle after reset || !cg_idle || cg_wake || arm ||
  arm one cycle ago``. The enable of an edge is decided in the cycle before it from flops of
  the cluster and its inputs (all from eclk flops of the dispatcher, arbiters and stores); the
  gate latches it while ``clk_i`` is low, so the gated clock never glitches and the enable
  path is a full-cycle path into the cell's clock-gating check.
* Wake-up latency: 0 cycles. An offer to a gated cluster raises the enable in the offer's own
  cycle, so the edge that ends that cycle reaches every unit and takes the job exactly as with
  the gate disabled (``job_ready_o`` is a function of flops that hold their values while gated);
  the offer's first cycle is never lost.
* Held outputs: while gated every flop holds, so every output keeps its value (``job_ready_o``,
  ``lane_busy_o`` and the idle levels are valid; no valid output is high, by the idle rule).
* Checkers: ``hce_cluster_chk`` is bound to ``hce_cluster`` and samples on the free-running
  ``clk_i``, so it sees every cycle; no handshake can complete at a gated edge, because every
  input valid wakes the cluster and every output valid is low while idle. Checkers bound into the
  units sample on ``clk_cl`` and see every edge at which their unit's state can change.
* Registers: ``CG_CTRL`` (engine offset 0x80) bit 0 disables the gating of every cluster
  (``cg_disable_i``); ``CG_GATED`` + 4c (0x84 + 4c) counts core c's gated cycles
  (``cg_gated_o``, high in a cycle whose closing edge is gated); FEATURE bit 21.
* Scan: ``test_en_i`` of the gate is tied low (no scan insertion in this flow).

Tests: ``test_cluster_clkgate`` (cluster bench, default set): an idle cluster is gated after
the node-stack sweep; a job offered to the gated cluster is taken at the edge that ends the
offer's cycle (0 cycles, as with ``cg_disable_i`` set) and is right; ``cg_disable_i`` keeps
the clock on; an armed state-bank or node-stack injection keeps the clock on and the gate
closes again once the arm has fallen; a state-bank injection armed over a gated cluster fires
once in the next job (ST_RETRY); the share of gated cycles under light load is printed (INFO).
Every other cluster test runs with the gating enabled. At the top level ``test_clk_gate``
(``dv/top``) checks the registers, a job on a gated cluster, node-stack scrubbing and the
light-load share.

Synthesis and timing
--------------------

``make synth-core`` synthesizes one cluster (``hce_cluster`` with the core and cluster file
lists, parameter defaults CORE_ID 0 and AXI_DATA_W 128) with ``syn/synth_unit.sh``: Yosys with
the slang frontend, coarse synthesis without ABC (``-noabc``) and Kogge-Stone carry
look-ahead, flop mapping, ABC speed mapping at the clock period; then OpenSTA at the ASAP7 RVT
slow corner before placement (ideal clocks, no wire load, data pins only; eclk 2500 ps, 50 ps
uncertainty, 500 ps delay on every input and output). The target prints the figures below and
fails on a missing report or on negative setup or hold slack.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - cells
     - 88,189 (7,710 flops), area 11,315 um2 (with sessions: save/restore engine, packer on
       the message path, block-buffer save reads; 69,357 cells and 9,211 um2 before)
   * - setup
     - WNS 0 ps, TNS 0 ps (no failing endpoint); worst slack +580.6 ps
   * - worst path
     - ``u_seq.gen_lane[0].u_word_fifo.rd_ptr_q`` to the padding unit's byte counter (named
       ``pad_ctx_sess[125]`` in the flattened netlist): the sequencer's word FIFO output,
       the padding unit's lane selection and the byte counter increment
   * - worst endpoint per unit
     - padding counter +580.6 ps, core +580.7 ps (state-bank parity bit); the controller,
       issue, save/restore engine, squeeze and output register endpoints are not among the
       report's worst endpoints
   * - hold
     - worst slack +17.2 ps

``make synth-core`` now keeps the RAM wrappers (node stack, node template) as black-box macros
of their size, as ``make synth`` does (``SYN_RAM_MACROS=1``), and every unit flow takes the
ASAP7 clock gate (``rtl/tech/asap7/synth.f``: the library's ICG cell, timed by its clock-gating
check). It was not run to completion on this release (a run with two SHA-2 rounds per cycle was
stopped after 67 minutes in ABC on the shared machine); the area by submodule below is from
``make cluster-area``.

The figures above were measured before the key port, the chain and tree sequencers and the
MAC, CHAIN and TREE passes were added; ``make synth-core`` was not run on this release (a run
of the whole cluster, node stack included, was stopped after 15 minutes in ABC). The new and
changed controller modules were synthesized on their own with the same script and settings
(``BUILD_DIR=... bash syn/synth_unit.sh <module> rtl/core/core.f,rtl/cluster/cluster.f eclk``):
``hce_cluster_ctrl`` 4,375 cells, worst slack +763.9 ps (job port to the padding job; measured
before its job fields moved into ``hce_cluster_lane``, which it instantiates);
``hce_cluster_issue`` 472 cells, +1,205.1 ps; ``hce_cluster_key`` 534 cells, +1,349.8 ps;
``hce_cluster_out`` 861 cells, +1,191.7 ps; no negative setup or hold slack.

No path needs a pipeline stage at 400 MHz. Not measured: timing after placement and routing,
the fast corner, and the AXI_DATA_W 64 build.

Area by submodule
~~~~~~~~~~~~~~~~~

``make cluster-area`` (``syn/cluster_area.sh``, which prints the table with
``syn/cluster_area.py``) synthesizes one cluster with the settings of ``make synth-core``
(default parameters: CORE_ID 0, AXI_DATA_W 128, every FEATURES bit) but keeps every module as
its own level and, as ``make synth`` does, every RAM wrapper as a macro of its size, counted
apart. Optimization does not cross a module boundary, so the total is above the cells per
cluster of a flattened run. Cells include the flops; the share is of the cluster's cells.
Measured on main before the block-buffer cut below (the RTL with the rewritten chain
sequencers, the squeeze unit's single word select and idle clock gating; 26 minutes on the
shared machine):

.. list-table::
   :header-rows: 1

   * - Instance (module)
     - Cells
     - Flops
     - Share
     - Why it is large
   * - ``u_core`` (``hce_core``)
     - 116,995
     - 5,500
     - 55.5 %
     - the unified core, below
   * - ``u_core.u_bbuf``
     - 36,206
     - 1,344
     - 17.2 %
     - the block buffer, 21 x 64 bits, and the direct chain feedback patch of every CHAIN
       algorithm (before the cut: a 1,344-bit byte shift of lane 0's output, a 512-bit shift
       of lane 1's, per message byte and lane the counter-window selects, a 3-to-1 placement
       select per buffer byte); 5,145 cells without any patch
   * - ``u_core.u_bank``
     - 28,244
     - 1,652
     - 13.4 %
     - the 25 x 64-bit state bank with 50 parity bits: the next-value select of each half from
       eight sources (clear, init, block load, schedule shift, SHA-2 round, chaining step, Keccak
       round, restore), 50 parity generation and 50 check trees
   * - ``u_core.u_keccak_round``
     - 11,981
     - 0
     - 5.7 %
     - one Keccak-f[1600] round per cycle
   * - ``u_core.u_mid``
     - 11,652
     - 1,671
     - 5.5 %
     - the midstate store, 25 x 64 bits with 50 parity bits, its check trees and report
   * - ``u_core.u_hreg``
     - 8,225
     - 512
     - 3.9 %
     - H0..H7, the two chaining adders, the IV, midstate and restore select
   * - other core parts
     - 20,687
     - 321
     - 9.8 %
     - SHA-2 schedule 3,525, SHA-2 round 3,227, constant ROM 2,091, control 1,039, and 10,805
       cells of ``hce_core`` itself: the save port's registered read select (H, 25 bank lanes,
       21 block-buffer words and the schedule-word pairs into 64 bits), the digest select into
       the squeeze copy (H or 21 rate lanes) and the interconnect of the units
   * - ``u_cts`` (``hce_cluster_cts``)
     - 34,970
     - 4,960
     - 16.6 %
     - chain and tree sequencers, below, and two RAM macros
   * - ``u_cts.u_cts_tree``
     - 23,819
     - 3,311
     - 11.3 %
     - tree sequencer: pass control and the stack map 5,141 (626 flops: 13 entries of slot,
       height, first leaf, spill sequence, compared pairwise in one cycle); two message builders
       4,679 each (692 flops: the 128-bit child aligner with its byte shift, the height and
       index patch); node-stack ECC, scrub and slot pool 3,389; spill output 1,881; spill reads
       1,443; feedback FIFO 606; the node stack (512 x 72) and the node template (32 x 64) are
       RAM macros
   * - ``u_cts.gen_chain[0].u_cts_chain``
     - 6,093
     - 1,005
     - 2.9 %
     - lane 0's chain sequencer: the template streams through; the block-buffer patch register
       (334 bits: 168-bit feedback mask, offset, two counter windows), the HMAC inner-digest
       buffer (8 words, 512 flops), the output register and the counter
   * - ``u_cts.gen_chain[1].u_cts_chain``
     - 4,451
     - 644
     - 2.1 %
     - lane 1's, with a 4-word digest buffer and a 64-bit feedback mask
   * - ``u_sqz`` (``hce_cluster_sqz``)
     - 31,007
     - 3,484
     - 14.7 %
     - squeeze path, below
   * - ``u_sqz.u_sampler``
     - 21,664
     - 1,975
     - 10.3 %
     - the rejection sampler: the coefficient packer 13,516 (1,047 flops: a 64-slot x 16-bit
       slot register with a slot-granular barrel-shift insert of a 32-slot group and a one-word
       move-down); 16 candidate rows of 24-bit compares and their compaction, 8,148
   * - ``u_sqz.u_squeeze``
     - 9,102
     - 1,509
     - 4.3 %
     - the digest copy register (Keccak rate lanes 0..20, 1,344 bits, written in one cycle), one
       21-to-1 word select and the byte-order conversion behind it
   * - ``u_pad`` (``hce_pad``)
     - 11,108
     - 1,128
     - 5.3 %
     - two padding lanes of 5,183 and 5,115 cells (byte packer, byte counter 1,532, final-block
       logic 371) and the block-buffer write port 534
   * - ``u_ctrl``, ``u_ctx``, ``u_seq``, ``u_key``, ``u_out``, ``u_issue``, ``u_cg``
     - 16,436
     - 2,486
     - 7.8 %
     - lane control 5,466 (job 3,378, events 1,255); save/restore 4,562 (request FIFO 1,683);
       read sequencer 3,957 (two word FIFOs 640 each); key port 1,156; output register 844;
       block issue 438; clock gate 13
   * - glue of ``hce_cluster``
     - 340
     - 0
     - 0.2 %
     - lane muxes between the chain and tree sequencers and the padding unit
   * - total
     - 210,856
     - 17,558
     - 100 %
     - and two RAM macros (``hce_tech_ram_2p_512x72`` node stack, ``hce_tech_ram_2p_32x64`` node
       template)

Against the table of the previous base RTL (204,440 cells, 18,225 flops, before the chain
sequencers were rewritten, the squeeze unit's select was cut and the direct feedback covered
every CHAIN algorithm): the block buffer +16,649 (19,557 to 36,206: the patch of every
algorithm), the chain sequencers -11,501 (22,045 to 10,544: the templates stream through, no
template buffer), the squeeze unit -2,005 (11,107 to 9,102), the state bank +1,106, the
core's own logic +1,113, the sampler +835; 667 flops fewer.

Arrays: no array of more than 4,096 bits is left in flops. The node stack (36,864 bits) and the
node template are behind the RAM wrapper and map to macros. The largest flop arrays are the
state bank and the midstate store (1,600 bits each: every lane is read and written in one
cycle by the Keccak round, CORE_INIT and the store's check), the squeeze copy and the block
buffer (1,344 bits each, written in one cycle), the sampler's slot register (1,024 bits,
shifted by a word per output word), the HMAC inner-digest buffer of lane 0's chain sequencer
(512 bits) and H (512 bits); a RAM wrapper gives one word per port per cycle, which none of
them can use.

Cuts:

* Block buffer (this release): the chain patch rotates the 64-byte step output by fb_off mod
  64 (lane 1 its 32-byte digest by fb_off mod 32) instead of shifting it across the 168-byte
  buffer, reaches the buffer bytes through wiring and one byte reversal per word, and selects
  the counter windows once per buffer half instead of per message byte and lane followed by a
  placement select (:doc:`core`, Midstate). ``syn/synth_unit.sh hce_core_bbuf rtl/core/core.f
  eclk``, the unit alone: 37,488 to 33,503 cells (-3,985, -10.6 %), 4,241 to 3,737 um2
  (-11.9 %), 1,344 flops (unchanged), worst setup slack +1,259 to +1,261 ps, hold +77.5 ps.
  The patch is still one stage in the CORE_INIT's cycle, so no cycle count moves.
* Squeeze unit (earlier in this release): one 21-to-1 word select instead of two, with the
  byte-order conversion after it instead of in front (squeeze page): 10,981 to 9,237 cells,
  1,457 to 1,288 um2, 1,452 to 1,509 flops (``syn/synth_unit.sh hce_squeeze``, the unit
  alone; 9,102 in the table above). The cost is one cycle at the start of a squeeze command
  whose skip is not a multiple of 8 (a resumed XOF squeeze); digests and XOF blocks start at
  byte 0, so no throughput figure moves.
* Chain sequencers (earlier in this release, chain sequencer page): the templates stream
  through instead of sitting in a 21-word and a 4-word buffer (22,045 to 10,544 cells in the
  two tables).
* Looked at and not cut: what is left of the block-buffer patch (about 28,000 cells over the
  buffer alone) is the two rotators, a 2:1 feedback select per byte of W0..W15 and, per buffer
  byte, a select of four counter-window halves over the feedback byte, all in the one cycle
  of the CORE_INIT. Cutting it further needs the counter bytes in the buffer before that
  cycle: the chain sequencer would offer step k+1's windows while block k runs and the buffer
  would take them one half per cycle through a narrow write port, which changes the chain
  sequencer's and the controller's pass timing; not done here. Kept after the earlier
  analysis of the previous table and not examined again on this RTL: the stack map (626 flops
  with the pass control; it compares every adjacent pair in one cycle, and it is 2.4 % of the
  cluster), the tree message builders (the template buffer is already in the RAM; what is
  left is the aligner and the patch of each lane), the sampler's packer (the slot register
  must hold a burst beside a whole group; a circular buffer trades the move-down for a read
  select of the same size), the padding lanes (one per SHA-256 lane, both run at once),
  ``hce_core_hreg`` (already H only, 512 flops, the midstate in ``hce_core_mid``), the state
  bank's select (its sources are mutually exclusive one-hot controls already; the masked share
  bank is a second instance, so its ports stay); the HMAC inner-digest buffers of the chain
  sequencers (768 flops per cluster) were not examined.

After the cut: ``make cluster-area`` was not run again on the RTL with the block-buffer cut (the
shared machine was loaded with the release runs); from the unit run above the cluster total
is expected about 4,000 cells lower (about 206,900), but that figure is not measured. ``make
synth-core`` (one round per cycle, the flattened cluster) was not run before or after the cut;
the two-round build was (:doc:`core`, Two rounds per cycle): 197,585 cells, worst setup
slack -12.1 ps, on the RTL before the cut.

Masked Keccak jobs (MASKED_KECCAK)
----------------------------------

With the option the cluster passes three things to and from its core (the masking page has the
core's part): ``hce_cluster_msk`` holds the masked flag of the job accepted on lane 0 (every
Keccak-family job runs there) and gives it to the core with every command, which keeps it for
the job at the Keccak CORE_INIT; it counts the cycles in which that job waits for PRNG bits
(the core's ``rnd_wait_o``) and, when the count reaches ``ent_timeout_i`` (EREG_ENT_TIMEOUT,
not 0), raises one lane 0 error with ST_ENTROPY_TIMEOUT on the sequencer-error input of the
kill unit, so the job ends like any other killed job (no output, the STATUS word with detail
0) and ``ent_tmo_o`` pulses. The seed port (``seed_valid_i`` / ``seed_ready_o`` / ``seed_i``,
``seed_req_o``, ``seed_rep_o``) and ``reseed_perms_i`` go straight to the core's PRNG;
``seed_valid_i`` is a wake event of the idle clock gate, so a seed word is taken even while
the cluster is idle. The masked flag also goes with the lane's key-store requests (the
MASKED_ONLY check). Block-buffer share 1 is written as zero for every word (the padding unit's
share-1 writes wait for the key store's shares; the masking page, Not built).
``make -C dv/unit/cluster MASKED=1`` runs ``test_cluster_masked`` (equality of every Keccak
mode and KMAC with reseeds, the masked figures, starvation and the time-out) beside the default
set.

Checks
------

``dv/assert/hce_cluster_chk.sv`` bound into every ``hce_cluster``: valid held and payload
stable on the job, read-command, per-lane read-data, output, core-command, squeeze-command and
per-lane status channels, at most one status register taken per cycle; the lane rules of job
acceptance (a 64-bit or Keccak job offered on lane 0 only, accepted only with both lanes idle;
a SHA-224/256 job only beside SHA-224/256); non-zero read-command lengths, squeeze byte counts
and core lane masks; DATA byte counts 1..8; one job per output burst; sequencer and padding
starts together, on an idle sequencer lane, and at most one lane at a time; block-buffer writes to
words 0..20 with both halves or to a schedule-word pair with one half; and the padding invariants
listed in :doc:`padding`. The common binds check the word, block-order and squeeze-order FIFOs. For
sessions: handshake hold on the context-store request, requests
inside the slot layout with ``set_valid`` only on a WRITE of the metadata word, and restore
writes into the padding unit only for a lane held for its restore (such a write is the one
buffer write allowed into a held half).

Key, pass and output channels: handshake hold on the key request, the key beats and the key
words to the padding unit (a kill may lower a key word), on each lane's pass descriptors,
pass message words and feedback words (a lane's kill may lower them, as the contract allows)
and on the tree sequencer's output words; key beats of 1..8 bytes; key words only for a lane
with a job; pass descriptors with a non-empty message; the padding unit takes a chain or tree
sequencer's word only on a lane that selects it; a HASH part starts its sequencer and padding
unit together, and a later padding start belongs to a running lane; one source loads the
output register per cycle (one-hot select of the two STATUS registers, the squeeze unit and
the tree sequencer); the lane rules with TREE outside the pairing class.

Verification
------------

After ``hce_cluster_lane`` was split out of ``hce_cluster_ctrl``, the default set (19 tests at
each of ``AXI_DATA_W=128`` and 64) and, on Datacenter-RoT, test_smoke, test_chain, test_hmac,
test_kmac, test_sessions and test_pair_unpair passed with the same simulated time per test as
before the split.

``make -C dv/unit/cluster`` (CI, both widths) runs the default set with the package's
functions, every FEAT_* bit of HMAC, KMAC, CHAIN and TREE set (``test_cluster_key_status``,
``test_cluster_mac``, ``test_cluster_mac_session``, ``test_cluster_chain`` and
``test_cluster_tree`` included);
``make -C dv/unit/cluster full`` builds the cluster with every FEAT_* bit and runs
``test_cluster_key_status``, ``test_cluster_mac``, ``test_cluster_mac_session`` (resident
parts included),
``test_cluster_chain`` and ``test_cluster_tree`` (the latter with spills and a double-bit
node-stack flip through ``stack_inj_i``; expected values from Python's hmac, hashlib
and pycryptodome; the key-store model ``key_store.py`` is written from the interface contract;
spill bursts are written into the test memory as the write DMA writes them and spill reads are
held until that many spill bursts are out, as the read DMA holds them). At the top level
(``make -C dv/top CFG=datacenter_rot``) test_smoke, test_csr_periphery, test_chain, test_tree,
test_tree_spill, test_tree_stack_ecc, test_cts_ctx_invalid and test_key_load pass with this
cluster and every FEAT_* bit of HMAC, KMAC, CHAIN and TREE set (test_sessions, test_pair_mix,
test_parity_retry, test_reset_under_traffic and test_ctx_residency passed with FEAT_CHAIN and
FEAT_TREE set); test_chain_perf measured 3,037
eclk for 16 SHA-256 chains of 15 steps against the target of 2,500 (a miss) before the direct
chain feedback. On Secure-boot
(``CFG=secure_boot``) test_chain and test_tree pass. Since this cluster was merged, the
top-level default set (``dv/top/Makefile``, run by ``make ci`` on both configurations) includes
test_chain, test_tree, test_tree_spill, test_tree_stack_ecc, test_cts_ctx_invalid,
test_chain_perf, test_tree_perf, test_hmac, test_kmac, test_mac_sessions, test_key_status,
test_key_zeroize_race, test_key_load_mix, test_hmac_latency and test_key_load.

Direct chain feedback, the join rule, the paired CORE_INIT and the split into
``hce_cluster_cts`` (this release): ``make -C dv/unit/cluster`` (the default set of 19 tests)
passes at ``AXI_DATA_W=128`` and 64; ``test_cluster_chain`` measures 76.4 eclk per paired
SHA-256 step at both widths from the accept to the last STATUS word divided by 15 (92.9 and
98.7 before), every CORE_BLOCK with both lanes. ``make -C dv/unit/core`` (13 tests) passes. At the top level, on
Datacenter-RoT and on Secure-boot, test_chain, test_chain_perf, test_chain_perf_var and
test_chain_faults pass; test_chain_perf measures 2,372 eclk at Datacenter-RoT (target 2,500,
met: it is no longer in ``dv/known_failures.txt``) and 9,155 on Secure-boot (one core, INFO),
and the paired block-to-block interval of the chain steps is 71 eclk (median and minimum,
``test_chain_perf_var``), the budget above. Also on Datacenter-RoT, with this release's RTL
before the last area change of the core's block-buffer patch (the counter-window compares; its
final form ran the cluster bench and the four chain tests on both configurations): test_tree,
test_hmac, test_pair_unpair, test_parity_retry, test_cts_ctx_invalid, test_tree_perf (160.5 eclk
per node, unchanged), test_mac_sessions and test_pair_mix pass. ``make lint`` and ``make elab``
are clean. The ``make -C dv/unit/cluster perf`` figures (its test_cluster_perf, run in the default
set) are unchanged (84.00, 68.06 and 24.00
eclk). The w64 figures are the same. Not run on this release: ``make -C dv/unit/cluster full``,
``make synth-core`` and the rest of the top-level default set.

Direct feedback for every CHAIN algorithm and the midstate reload at patch steps (this release):
``make -C dv/unit/cluster`` with ``test_cluster_chain``, ``test_cluster_mid_parity``,
``test_cluster_mac``, ``test_cluster_tree``, ``test_cluster_parity``, ``test_cluster_retry``,
``test_cluster_abort``, ``test_cluster_dual`` and ``test_cluster_perf`` at ``AXI_DATA_W=128``:
all nine pass (test_cluster_perf: 84.00, 68.06 and 24.00 eclk, unchanged);
``test_cluster_chain`` measures 76.3 eclk per paired SHA-256 step (76.4 before).
``test_cluster_mid_parity`` places every row at a ``bb_patch`` step now (every CHAIN step after
the first): SHAKE256 and SHA-224/256 one group reload (one ``corr`` record, the job completes,
on a retried attempt too), SHA-512 and SHA-256 one group twice and SHAKE256 two groups end
ST_STATE_PARITY with DET_PAR_MID_BIT. Not run on this release: the default set's other tests at
both widths, ``make -C dv/unit/cluster full`` and ``make synth-core``. At the top level on this
RTL: Datacenter-RoT test_chain_perf (2,373 eclk, target 2,500), test_chain_perf_var,
test_chain_shake_perf, test_chain_faults_wide, test_hmac, test_midstate_parity,
test_cts_ctx_invalid, test_tree, test_parity_retry and test_mac_sessions pass; Secure-boot
test_chain, test_chain_faults, test_chain_faults_wide, test_midstate_parity, test_chain_perf_var
and test_chain_shake_perf pass; Datacenter-RoT test_chain and test_chain_faults passed on the
RTL one commit before (which differs only in lane 1's unused patch byte enables and the form of
the block buffer's placement loop). The per-step figures are in :doc:`cts_chain` (Results).

Controller split (``hce_cluster_lanes``, ``hce_cluster_state``), the removed count-written
output and the release of the kept midstate (this release; cycle timing of every job without a
kept midstate unchanged): ``make -C dv/unit/cluster AXI_DATA_W=128`` with
``test_cluster_mid_zero`` (new), ``test_cluster_clkgate``, ``test_cluster_chain``,
``test_cluster_tree``, ``test_cluster_session``, ``test_cluster_abort``,
``test_cluster_mid_parity``, ``test_cluster_retry`` and ``test_cluster_dual``: all pass
(``test_cluster_chain`` 76.4 eclk per paired SHA-256 step, unchanged); ``make
test-cluster_ctx`` (3 tests) passes. At the top level on Datacenter-RoT test_smoke,
test_chain, test_tree, test_chain_faults, test_tree_pair_lane_ecc, test_clk_gate,
test_chain_perf (2,372 eclk) and test_tree_perf (84.7 and 49.1 eclk per node, 99.7 % paired)
pass, and test_chain_shake_perf (975 eclk, 32.5 per step; a later job from the kept midstate
head 52) and test_chain_perf_var (SHA-512 93.1 eclk per step) give the figures of the README;
on Secure-boot test_smoke, test_chain, test_tree, test_chain_faults and
test_tree_pair_lane_ecc pass. ``make lint`` (every configuration, every module alone, slang,
Verible, sw) and ``make elab`` (6 configurations) are clean. Not run on this release: the default set's other 13 tests at 128 bits, the whole set at
64 bits and with two rounds per cycle (``cluster.64``, ``cluster.r2``), ``make -C
dv/unit/cluster full``. ``test_cluster_mid_zero`` was not run against the RTL before the
release (the store stays non-zero there by construction).

With the rejection sampler in the cluster: the default set of ``make -C dv/unit/cluster``
(19 tests at ``AXI_DATA_W=128`` and 64) passes; SAMPLE jobs themselves are tested at the top
level (``test_sample``, ``test_sample_invalid``, ``test_sample_errors``, ``test_sample_perf``,
both configurations, all passing) and the sampler alone in ``dv/unit/sampler``; the cluster
bench has no SAMPLE test of its own.

