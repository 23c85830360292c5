Engine front end: dispatcher, arbiters and engine registers
============================================================

The engine front end (eclk) sits between the engine sides of the clock-domain crossings and
the core clusters. ``hce_eng_top`` holds it together with one ``hce_cluster`` per core.

Files
-----

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``hce_disp_pkg``
     - engine command type (job or engine abort), job-table entry states, engine register
       offsets
   * - ``hce_dispatcher``
     - the dispatcher: connects the four units below
   * - ``hce_disp_win``
     - job window and ordering relations, command intake, entry states, engine abort, the
       ST_ABORTED status register, parity retry, lane aborts
   * - ``hce_disp_sel``
     - selection and placement: targets, eligibility, oldest-first choice, target choice,
       bypass, pair hold
   * - ``hce_disp_issue``
     - issue register, lane assignment and lane class records
   * - ``hce_disp_res``
     - context residency records and the per-entry residency hits
   * - ``hce_rdcmd_arb``
     - round robin among the clusters' read commands into the read-command FIFO
   * - ``hce_out_arb``
     - burst arbiter among the clusters' output words and the dispatcher's status words
       into the output FIFO; reports every STATUS word that passes
   * - ``hce_eng_regs``
     - engine-domain registers behind the CSR crossing
   * - ``hce_ras_evt_arb``
     - collects the engine's RAS events (state-bank parity, context store, parity retries)
       into the RAS event FIFO
   * - ``hce_eng_top`` (rtl/top)
     - the eclk domain: the units above and the clusters
   * - ``hce_eng_cmd_mux`` (rtl/top, aclk, in ``hce_bus_top``)
     - merges the queue manager's jobs and engine aborts into the job FIFO

Engine commands
---------------

The job FIFO carries ``hce_eng_cmd_t``: either a launched job (``hce_job_t``) or an engine
abort with a mask of queues. ``hce_eng_cmd_mux`` merges the queue manager's job channel and
its engine-abort channel in front of the FIFO (an abort has priority; a word offered to a full
FIFO stays chosen until it is taken, and is offered only while its source keeps its valid high,
so a source that drops its valid is never pushed with a stale payload). Because the abort
travels behind every job launched before it, each such job is in the window or on a core when
the abort arrives, so no job of an aborted queue escapes the abort by still being in the
crossing.

Job table
---------

The window has ``DISPATCH_WINDOW`` entries in flops, indexed by the job id. The queue manager
hands out job ids below ``DISPATCH_WINDOW`` and reuses an id only after the completion record
of its previous job was written, which is long after the entry was freed; a job whose entry is
still in use waits in the job FIFO (``cmd_ready_o`` low), so an early reuse stalls instead of
overwriting. A job whose id is at or above ``DISPATCH_WINDOW`` has no entry: the dispatcher
takes it from the FIFO, discards it (no STATUS word is sent for it) and sets the sticky
``bad_job_id`` bit of DISP_STATUS, so the FIFO head never blocks on it and the fault is visible
to software. With matching ``DISPATCH_WINDOW`` parameters the queue manager never sends such
an id; ``hce_disp_chk`` asserts it. Each entry holds:

.. list-table::
   :header-rows: 1

   * - Field
     - Use
   * - state
     - FREE, WAIT, ISSUE (in the issue register), RUN (accepted by a core), ABORT (aborted
       before it ran, needs a status word), STATUS (its status word is in the status register)
   * - core job
     - ``hce_core_job_t`` built when the job enters: descriptor fields, ``out_len`` resolved
       (0 selects ``alg_digest_bytes``); ``retry`` set when its first attempt ends
       ``ST_RETRY``; ``lane`` and ``ctx_resident`` are set when the job is issued
   * - class bits
     - pairing class (SHA-224/256 class), context user, saves its context, restores a context
       (the ``hce_disp_pkg`` functions ``job_pairs``, ``job_uses_ctx``, ``job_saves_ctx``,
       ``job_restores_ctx``, see Placement and Residency)
   * - queue
     - SQ order within the queue, engine abort
   * - context user, context slot
     - serialization of jobs on one context
   * - assigned core and lane
     - lane abort, lane release and residency record when the job ends; after an
       ``ST_RETRY`` the core of the first attempt (for the retry event)
   * - parity lane
     - the state-bank lane of the ``ST_RETRY`` word (detail field ``DET_PAR_LANE_LSB``)
   * - abort pending
     - the job was aborted while it was being handed to a core; the lane abort follows as
       soon as the core has taken it (clears when the pulse is sent)
   * - aborted
     - sticky: the job's queue was aborted after the job entered (set by an abort in any state,
       cleared only when the entry is allocated to a new job); decides an ``ST_RETRY`` end

Three bit matrices record the order between entries; each row is written when its entry
is allocated and the entry's column is cleared in every other row:

* ``older[i][j]``: entry ``i`` arrived before entry ``j`` (arrival order is the order the queue
  manager launched the jobs, which is SQ order within each queue);
* ``blk_queue[i][j]``: ``j`` is older than ``i`` and of the same queue;
* ``blk_ctx[i][j]``: ``j`` is older than ``i``, both use the same context slot and at least
  one of them writes it.

A job uses its context slot unless it is a one-shot job (first and last part, no squeeze);
CHAIN and TREE jobs use it for their cached midstate and only read it (``job_reads_ctx_only``):
two such jobs on one slot do not block each other, so many chains or trees with one cached
midstate run at once, while a session part on that slot waits for every older reader and every
younger reader waits for it. A retried entry keeps its rows and columns:
it is still older than every job that entered after it, and younger jobs of its queue that wait
stay behind it.

Placement and selection
-----------------------

Targets are core-lanes (target ``t = 2c + l``). A lane is free when the cluster's
``lane_busy_o`` is low and the dispatcher has no job assigned to it (the assignment covers the
cycles before ``lane_busy_o`` rises and after the STATUS word has left the cluster). From the
lane state the selection forms three target sets:

* idle lane 0: lane 0 of a core whose two lanes are free;
* idle: either lane of such a core;
* pair target: a free lane whose partner lane is assigned to a job of the SHA-224/256 class
  (the dispatcher's own per-lane class record, written when a job is loaded for the lane).

A job of the SHA-224/256 class (``job_pairs``: algorithm SHA-224 or SHA-256 with operation
HASH, HMAC or CHAIN; ``job_tree_small``: a SHA-224/256 TREE of fewer than ``TREE_PAIR_LEAVES``
(8) leaves) may take a pair target or an idle core; every other job only lane 0 of an idle
core. TREE jobs:

* every TREE job runs on lane 0 (its core's node stack and tree sequencer are there): its
  target sets are masked to the lane-0 targets, for the eligibility as well as the choice, so
  a tree never takes lane 1 and never sits beside another tree;
* a small SHA-224/256 tree is of the pairing class: it may start on lane 0 beside a
  SHA-224/256 job on lane 1, and lane 1 beside it is a pair target;
* a SHA-224/256 tree of ``TREE_PAIR_LEAVES`` leaves or more takes lane 0 of an idle core with
  its class bit clear, so lane 1 stays unassigned and is no pair target: the cluster runs the
  tree on both lanes (paired tree, :doc:`cts_tree`, "Pairing"; lane 1's ``lane_busy_o`` is
  high while it runs);
* every other TREE (SHA-384/512, SHA3, SHAKE) takes lane 0 of an idle core as before.

A second TREE job waits for a core with lane 0 free under these rules. With ``TREE_JOBS`` = 2
(``hce_disp_sel`` parameter from ``hce_top``; two tree contexts per core, :doc:`cts_tree`, "Two
jobs on one core"; off in both shipped configurations) a small SHA-224/256 tree (the pairing
class) is not masked to lane 0: it takes a pair target or a lane of an idle core like the other
jobs of its class, so it may start beside a small tree or a SHA-224/256 job on either lane.
Larger SHA-224/256 trees still take an idle core (paired) and SHA-384/512 and Keccak trees the
whole core. Not built: a large SHA-224/256 tree that finds no idle core taking lane 1 after the
lane release of a paired tree (the cluster ties the release low). Preference, first
match wins:

.. list-table::
   :header-rows: 1

   * - Job
     - Target
   * - SHA-224/256 class
     - 1. its resident core-lane, if that is a pair target; 2. the lowest pair target;
       3. its resident core-lane, if its core is idle (this may be lane 1 of an idle core);
       4. lane 0 of the lowest idle core
   * - other
     - 1. lane 0 of its resident core, if that core is idle; 2. lane 0 of the lowest idle core

"Resident" is the residency hit of the entry (see Residency); a job has at most one. Pairing
comes before an idle core, as the interface rule says, and residency decides among targets of
the same rank. A job of another class is recorded on lane 0 only; its class bit is clear, so
lane 1 of its core is no pair target. The cluster joins a job placed on a pair target into the
lockstep at its partner's next block boundary; a lane that frees while its partner runs is a
pair target in the next cycle and takes the oldest eligible SHA-224/256 job at once (refill).
A lane whose job ends alone leaves the core's other lane running (unpairing on abort, poison,
parity or uneven length is the cluster's: it ends only the affected lane).

CHAIN jobs need nothing more from the dispatcher: two SHA-224/256 CHAIN jobs placed on one core
(a pair target, as above) run their steps in lockstep, and each step's feedback stays in the
core (the direct feedback path, see :doc:`cts_chain`); the cluster's join rule keeps the two
lanes' steps together (see :doc:`cluster`). The dispatcher places one CHAIN job per lane; it
never places two on one lane.

An entry is eligible when its order allows the start and a target for its class exists:

* it waits, no older entry of its queue still waits (jobs of a queue start in SQ order), and no
  older entry on its context is in the window at all (jobs on one context run in order, one at
  a time, across all queues; the older job's context is written back before its STATUS word
  leaves the cluster);
* an idle core exists, or the entry is of the SHA-224/256 class and a pair target exists.

Placeability is part of eligibility, so a 64-bit or Keccak job that waits for an idle core
does not hold back a younger SHA-224/256 job that can pair. Among the eligible entries the
oldest is chosen (one AND-OR level over the ``older`` matrix). Each entry's target is computed
in parallel from its class and residency hits; the chosen entry's core job, target and
residency bit go through one-hot AND-OR muxes into the issue register, with ``lane`` and
``ctx_resident`` written into the core job. One job is loaded per cycle at most, so two
SHA-224/256 jobs and an idle core take lane 0 in one cycle and lane 1 (now a pair target) in
the next.

Pair hold. A job that needs a whole core could wait for ever while SHA-224/256 jobs keep
refilling lanes, since no core becomes idle. While an entry of the other class has its order
satisfied and no core is idle, every SHA-224/256 job placed on a pair target is counted; at
``PAIR_BYPASS_MAX`` (8) the pair targets are withheld, the cores drain, and the first idle core
goes to the oldest eligible job, which is the waiting job or an older one. The count restarts
when no such job waits or a core is idle. FENCE is not the dispatcher's: the queue manager
launches a FENCE job only after the earlier jobs of its queue have completed.

The issue register offers the job to one cluster (``job_valid_o`` one-hot, shared ``job_o``)
and holds it until that cluster takes it. The cluster's ready follows the same lane rules,
so an offer is taken in its first cycle unless the cluster is busy otherwise.

Bypass: a job leaving the job FIFO whose order allows the start at once (no older entry of its
queue waits, no older entry on its context is in the window) and that has a target, while no
entry in the window is eligible and the issue register is free or being taken, goes straight
into the issue register with the same target choice (its residency hits come from a compare of
its context key with the records); its entry is allocated in the same cycle in state ISSUE, with
the same relation rows as any other entry. Oldest-first order is kept, since nothing older
could start in that cycle.

Latency: a job that takes the bypass is offered to its core one eclk cycle after it leaves the
job FIFO (in the cycle after the FIFO handshake); any other job after its window write and
selection, two eclk cycles or more.

Ends and parity retry
---------------------

An entry ends when its job's STATUS word passes the output arbiter (``done_valid_i`` with
``done_i``, ``hce_done_t``: job id, status, detail; one cycle after the word is taken):

* a RUN entry with any status but ``ST_RETRY``, or a STATUS entry whose ``ST_ABORTED`` word was
  sent, becomes FREE; a RUN entry's lane assignment is released;
* a RUN entry with ``ST_RETRY`` goes back to WAIT with the core job's ``retry`` bit set, every
  ordering relation kept, the window count unchanged; its lane is released, the core of the
  attempt and the bank lane of the detail field (``DET_PAR_LANE_LSB``, 5 bits) are kept. If its
  queue was aborted at any time since the job entered (the entry's sticky aborted bit: the
  lane abort came too late to change the word, for instance because a parity upset had already
  ended the attempt ``ST_RETRY``) or is aborted in that cycle, it goes to ABORT instead and ends
  ``ST_ABORTED`` without a second attempt. The abort-pending bit cannot decide this: it clears
  when the lane abort is sent, which may be long before the ``ST_RETRY`` word passes;
* a waiting retried entry is like any waiting entry: an abort of its queue ends it
  ``ST_ABORTED``, and it is placed by the rules above on any core.

The retry event: in the first cycle a retried job is offered to a core (it was loaded into the
issue register in the cycle before), ``retry_evt_valid_o`` pulses from a flop with
``retry_evt_o`` (``hce_ras_evt_t``: ``RAM_STATE_BANK``, or ``RAM_MIDSTATE`` when the first
attempt's ``ST_RETRY`` detail has ``DET_PAR_MID_BIT`` set (a midstate error at a direct-feedback
chain step, cluster page, Midstate check), the core of the first attempt, ``evt.corr`` = 1,
``evt.uncorr`` = 0, ``evt.addr`` = the bank lane or the midstate word). A retried job that is
aborted before its retry is issued (an ABORT entry with ``retry`` set, from WAIT or from the
``ST_RETRY`` end above) sends the same event in the first cycle its ``ST_ABORTED`` word is in
the status register, since the cluster sends no event for ``ST_RETRY`` and the first attempt's
upset would otherwise go uncounted. The event flop takes one event per cycle: loading such an
entry into the status register waits for one cycle when a retried entry is loaded into the
issue register in the same cycle (each retried entry is loaded once, so the wait ends). The
status-load enable thus depends on the selection's fill; it adds one gate after the selection
(``make synth-disp``, see Timing). The RAS event collector
counts it as a corrected state-bank event (``retry_evt_valid_i``, ``retry_evt_i`` of
``hce_ras_evt_arb``, through the nets ``disp_ras_retry_evt_valid`` and ``disp_ras_retry_evt``). A
STATUS word for an entry in any other state changes neither the entry nor the window count;
``hce_disp_chk`` asserts that no such word arrives, that ``ST_RETRY`` comes only for a running
entry and that the count equals the number of valid entries. A retried job that ends
``ST_RETRY`` again would run again; the cluster never sends that (the retry attempt ends
``ST_STATE_PARITY``).

Residency
---------

``hce_disp_res`` keeps one record per core-lane: valid, wide (both halves), and the context key
``hce_res_key_t`` (slot, algorithm, operation, squeeze phase).

* Write: a RUN entry whose job saves its context ends ``ST_OK`` on core c, lane l, and the
  context store's valid bit of the slot (``ctx_slot_valid_i``, the store's ``slot_valid_o``)
  is set. A job saves
  its context unless it is one-shot (first and last, no squeeze) or the last part (last, no
  squeeze) of a fixed-output algorithm; CHAIN and TREE count as not saving; a KMAC without its
  XOF flag has a fixed output. The record's phase is squeeze when the saving job was a squeeze
  job or a last part (an XOF's squeeze state); a 64-bit or Keccak job's record is wide and sits
  on lane 0. A SHA-384/512 or Keccak CHAIN job (``job_keeps_mid``) that ends ``ST_OK`` also
  writes a record, wide on lane 0, with its slot, algorithm, OP_CHAIN and the absorb phase: the
  cluster keeps the slot's midstate in the core's midstate store (cluster page, Kept midstate).
* Drop: when a job is loaded for a lane whose halves overlap the record (a 64-bit or Keccak job
  uses both halves of its core, a SHA-224/256 job those of its lane; a wide record covers both);
  when a job that uses a context slot and may write it (not CHAIN or TREE, which only read
  their slot) is loaded for any lane and the record holds that slot (a job's own record on its
  own lane is dropped by the first rule: the job changes the state, and writes a new record if
  it ends ``ST_OK`` and saves or keeps its midstate); and on ``ctx_inval_valid_i`` / ``ctx_inval_slot_i``
  for the slot (every invalidation of the context store); and whenever the store's valid bit of
  the record's slot is clear. A drop wins over a write in the same cycle.
* Hit: a job that restores a context (``job_restores_ctx``: an update, a last part or a squeeze
  job; not CHAIN or TREE) or a SHA-384/512 or Keccak CHAIN job (its midstate) hits a valid
  record, whose slot's store valid bit is set, whose key
  equals its own (slot, algorithm,
  operation, and squeeze phase equal to its squeeze flag). A mismatched job does not hit, so it
  restores from the store, which ends it ``ST_CTX_INVALID`` as the Sessions rules say. When a job
  is loaded for the core-lane of its hit, ``ctx_resident`` is set in its core job.

A slot has at most one record of a session context (any job that may write the slot drops the
others when it is issued); CHAIN midstate records of one slot may sit on several cores, and a
CHAIN job hitting several takes the lowest idle one among them. A record becomes valid only
from invalid (its lane held the saving job, whose issue dropped the old
record). The hit bits per entry and core-lane are therefore flops: computed when the entry is
written (its key against the records, and against a record written in the same cycle) and, for
every entry, when a record is written (the new key against each entry's key, 16 compares); a
dropped record masks its column at once, and so do an invalidation report and a clear slot
valid bit of the record's slot (a 64:1 select of ``ctx_slot_valid_i`` per record, from flops).

The store sets a slot's valid bit with the save's metadata write, before the saving job's
STATUS word leaves the cluster, and clears it at once on an invalidation, but reports the
invalidation on ``ctx_inval_valid_i`` from a pending set 2 to ``NUM_CONTEXTS`` + 1 cycles
later. The valid bit therefore closes two holes of the report alone: an invalidation between
the save and the job's ``ST_OK`` word (the report passes before the record is written, which
then sees the clear bit and is not written), and a job loaded with ``ctx_resident`` for a slot
that is already invalid but not yet reported. An invalidation that arrives after a job has been
loaded with ``ctx_resident`` does not recall it: the job runs from the core's state, which is
the context as the previous part left it.

Engine abort
------------

An abort command is taken in one cycle. For every valid entry of a masked queue:

* WAIT becomes ABORT: the dispatcher sends the job's STATUS word itself (``ST_ABORTED``,
  detail 0) through the output arbiter, lowest entry first, one at a time through a status
  register;
* ISSUE (or selected in the same cycle) and RUN set the entry's abort flag; once the entry is
  RUN the dispatcher pulses the cluster's ``abort_i`` for the job's lane for one cycle, and
  the cluster ends the job with ``ST_ABORTED`` (or it completes normally if its STATUS word
  was already on its way).

ABORT and STATUS entries keep blocking younger jobs on the same context until their STATUS
word has passed, so the order on a context holds across an abort.

Read-command arbiter
--------------------

``hce_rdcmd_arb`` grants one command per cycle round robin among the clusters (a single
cluster is wired straight through) into the read-command FIFO, whose storage registers the
granted command and whose ready is a flop. A stalled offer keeps its grant: a register holds
the stalled grant (one-hot) and, while it is set, only that cluster's request reaches the
round-robin arbiter. The command at the FIFO input therefore stays stable until it is taken,
nothing is pushed if the held cluster drops its valid (the hold then clears), and the rotating
priority moves past the cluster whose command was taken.

Output arbiter
--------------

``hce_out_arb`` has ``NUM_CORES + 1`` requesters: the clusters and the dispatcher's status
register (index ``NUM_CORES``). A requester keeps the grant from the first word of a burst
until a DATA word with ``burst_end`` or a STATUS word transfers; between bursts the grant
rotates round robin. A stalled offer keeps the grant as well, so the word at the FIFO input
stays stable until it is taken. The frozen grant is a one-hot register; while it is set only
the locked requester's valid reaches the round-robin arbiter, so the arbiter's grant is the
locked one and its priority moves past the requester whose burst starts (when the burst's first
word is taken). A locked requester may drop its valid inside a burst (nobody else is granted);
a requester that drops its valid while stalled outside a burst releases the grant. The granted
word goes straight into the output FIFO (its storage registers the word, its ready is a flop)
at one word per cycle. Each STATUS word that passes is reported one cycle later as
``done_valid_o`` with ``done_o`` (``hce_done_t``: job id, status, detail, from a register loaded
when the word is taken) to the dispatcher, and counted by the engine registers
(``arb_done_valid_i`` with ``arb_done_status_i``; JOBS_DONE counts only words that end a job,
not ``ST_RETRY``).

Retry hold. When a job's ``ST_RETRY`` word is taken, the arbiter sets the job's wait flag (one
flop per job id); it clears when the job's bit of ``rew_tgl_i`` changes. That bit is the write
DMA's rewind-done toggle, synchronized to eclk bit by bit in ``hce_cdc``: the write DMA toggles
it once per ``ST_RETRY``, after it has taken that word and every BRESP of the job's first attempt
has returned, so the change seen is always the one of this retry. While the flag is set, a
cluster whose offered word is a DATA word of that job does not request (its valid is masked
before the round-robin arbiter); the retry's words wait in their cluster, STATUS words and every
other requester's words pass, and the output FIFO's head is never a word that cannot be taken.

Spill credit. Per core the arbiter counts the spill header words it has passed
(``spill_sent_q``, ``SPILL_RET_W`` = 3 bits, wrapping) and converts the write DMA's Gray count
of that core's spill BRESPs (``spill_ret_gray_i``, synchronized bit by bit in ``hce_cdc``) to
binary; their difference is the core's spill bursts still owed a BRESP (the lag of the
synchronizer only makes it larger). While it is ``SPILL_CREDITS`` = 5 (the write DMA's four in
flight and its park, write DMA page, Spill credit), a cluster whose offered word is a spill
header does not request, exactly like a held retry word: its valid is masked before the
round-robin arbiter, the header is the first word of its burst so no grant is locked on it,
and every other requester goes on. The cluster's later words wait behind the header in its
output register, as they would behind any word that is not taken.

Engine registers
----------------

``hce_eng_regs`` answers the CSR requests that the CSR block forwards over the CSR crossing,
one at a time, with a registered response one eclk cycle after the request. Offsets in the
first table are from ``ENG_REG_BASE`` (0x800).

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Bits
   * - 0x00
     - DISP_STATUS
     - RO
     - ``hce_disp_status_t``: [0] idle (window empty), [1] a job waits in the issue register,
       [2] a job with an id at or above ``DISPATCH_WINDOW`` was discarded (sticky until reset),
       [12:8] window entries in use
   * - 0x04
     - LANE_BUSY
     - RO
     - bit 2c+l: lane l of core c has a job (cluster ``lane_busy_o``)
   * - 0x08
     - LANE_SHA256
     - RO
     - bit 2c+l: lane l of core c runs SHA-224/256 (cluster ``lane_sha256_o``)
   * - 0x0C
     - LANE_ASSIGNED
     - RO
     - bit 2c+l: the dispatcher has a job on lane l of core c
   * - 0x10
     - WIN_VALID
     - RO
     - bit j: the window entry of job id j holds a job
   * - 0x14
     - WIN_RUNNING
     - RO
     - bit j: job id j has been taken by a core and not finished
   * - 0x18
     - JOBS_IN
     - RO, write clears
     - jobs taken into the window (wraps)
   * - 0x1C
     - JOBS_DONE
     - RO, write clears
     - jobs ended: STATUS words that passed the output arbiter with a status other than
       ``ST_RETRY`` (a retried job is counted once; wraps)
   * - 0x20
     - JOBS_ABORTED
     - RO, write clears
     - jobs ended ``ST_ABORTED`` by the dispatcher before they ran (wraps)
   * - 0x24
     - RAS_DROPPED
     - RO, write clears
     - RAS events lost at a full source FIFO of the RAS event collector: [23:0] count
       (saturates), [30:24] sticky, one bit per source (24 + c: state-bank parity of core c,
       28: context store, 29: context-store scrub reports, 30: parity retries), [31] sticky
       for any key-store, node-stack or midstate source; a write clears the count and every sticky bit
       (an event in that cycle counts as the first)
   * - 0x28
     - TREE_LIMIT
     - RW
     - [8c+7:8c]: node-stack limit of core c's TREE jobs (0: no register limit; bytes of
       absent cores read 0, their writes are ignored); to cluster c's ``tree_limit_i``

The engine registers also answer these CSR offsets (absolute, forwarded by the CSR block):

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Bits
   * - 0x460
     - INJECT
     - RW
     - engine copy: [3:0] RAM id, [4] double, [5] arm, [9:8] core; the CSR block forwards every
       write and the reads while [3:0] names an engine RAM
   * - 0x464
     - INJECT_BITS
     - RW
     - engine copy: [7:0] bit a, [15:8] bit b
   * - 0x468
     - SCRUB_CTRL
     - RW
     - engine copy: [0] enable, [31:16] interval; drives ``scrub_o`` (``hce_scrub_ctrl_t``)
   * - 0x548
     - KEY_STATUS
     - RO
     - ``key_slot_valid_i`` (the key store's slot valid bits; bits of absent slots 0)
   * - 0x54C
     - KEY_PENDING
     - RO
     - ``key_slot_pending_i`` (a load or zeroize of the slot waits or is being written)
   * - 0x580
     - CTX_INVALIDATE
     - WO
     - a write with [31] set pulses ``ctx_inval_valid_o`` with ``ctx_inval_slot_o`` = [5:0]
       for one cycle; a slot at or above ``NUM_CONTEXTS`` answers SLVERR and pulses nothing;
       reads 0
   * - 0x584
     - CTX_VALID_LO
     - RO
     - ``ctx_slot_valid_i`` bits 31:0 (bits of absent slots 0)
   * - 0x588
     - CTX_VALID_HI
     - RO
     - ``ctx_slot_valid_i`` bits 63:32 (0 with 32 contexts or fewer)

A write to DISP_STATUS, LANE_BUSY, LANE_SHA256, LANE_ASSIGNED, WIN_VALID or WIN_RUNNING (and
to VFY_FAULT_LAST with VERIFY, ENT_STATUS with MASKED_KECCAK) answers SLVERR and changes nothing;
writes to KEY_STATUS, KEY_PENDING, CTX_VALID_LO and CTX_VALID_HI are ignored and answered OKAY.
Every other forwarded
address answers SLVERR: the rest of the engine window and any access not 32-bit aligned
(``KEY_ZEROIZE`` is a CSR-block register and never reaches the engine). An event in the cycle its
counter is cleared counts as the counter's first.

The engine copies of INJECT, INJECT_BITS and SCRUB_CTRL are one ``hce_inj_regs`` (``rtl/common``),
the same register block that the CSR block's RAS unit (``hce_ras``) instantiates for the bus
domain; it takes the RAM id count as the parameter ``NUM_IDS`` (an id at or above it arms
nothing), and each domain decodes the armed RAM id to its own targets and gives the block the
armed target's fired report.

Injection. The engine copy of INJECT arms one target: ``par_inj_o[c]`` (``hce_ecc_inj_t`` to
cluster c's ``par_inj_i``) carries ``arm`` only while the copy names ``RAM_STATE_BANK`` and
core c; ``ctx_inj_o`` (to the context store's ``inj_i``) only while it names ``RAM_CTX``;
``key_inj_o`` to the key store's ``inj_i`` only while it names ``RAM_KEY``; ``stack_inj_o[c]``
to cluster c's ``stack_inj_i`` only while it names ``RAM_NODE_STACK`` and core c (an injection
armed there stays armed until the cluster's node stack reports it). ``dbl``, ``bit_a`` and
``bit_b`` go to every target. The arm clears in the cycle after
the armed target reports ``par_inj_fired_i[c]``, ``ctx_inj_fired_i``, ``key_inj_fired_i`` or
``stack_inj_fired_i[c]``; a write of INJECT in the same cycle wins. A fired report of a target
that is not armed is ignored. The bus-domain copy arms the descriptor buffer and the read
buffer and is cleared by their reports; the copy of the other side keeps ``arm`` set, which is
why the CSR block reads INJECT from the side that holds the target.

Scrub control. ``scrub_o`` is the engine copy of SCRUB_CTRL, a level (``enable``,
``interval``) to the scrubbers of the context store, the key store and the clusters' node
stacks.

RAS events
----------

``hce_ras_evt_arb`` collects the engine's RAS events and sends them into the RAS event FIFO as
``hce_ras_evt_t``, through a skid buffer. Sources:

* the state-bank parity events of each cluster (``par_evt_i[c]``, one-cycle pulses without a
  ready, ``corr``, ``uncorr`` or both, with a lane address): ``RAM_STATE_BANK``, core c;
* the context store's ``ctx_evt_i`` (``hce_ecc_evt_t`` pulse, RAM word address):
  ``RAM_CTX``;
* the context store's scrub reports ``ctx_scrub_valid_i`` / ``ctx_scrub_addr_i`` (an
  uncorrectable word found by its scrubber): ``RAM_CTX``, sent with ``corr`` and ``uncorr``
  clear, which the RAS unit takes as a no-job error-log record and does not count (the store's
  ``ctx_evt_i`` has counted the read);
* the dispatcher's ``retry_evt_valid_i`` / ``retry_evt_i`` (``hce_ras_evt_t``, a corrected
  state-bank event for each retry issued or aborted before it ran), passed on with its RAM id,
  core and event;
* the key store's ``key_evt_i`` (``RAM_KEY``, RAM word address) and its scrub reports
  ``key_scrub_valid_i`` / ``key_scrub_addr_i`` (``RAM_KEY``, no flag: a no-job record);
* each core's node-stack events ``stack_evt_i[c]`` and scrub reports ``stack_scrub_*[c]``
  (``RAM_NODE_STACK``, core c), from the clusters' ``stack_evt_o`` and ``stack_scrub_*_o``.

Sources are numbered 0..3 state-bank parity of core c, 4 context store, 5 its scrub reports,
6 parity retries, 7 key store, 8 its scrub reports, 9..12 node stack of core c, 13..16 their
scrub reports, 17..20 midstate parity events of core c (RAM_MIDSTATE; ``4 * MAX_CORES + 5``
sources, one ``drop_o`` bit each).

Every event is kept: each source has its own FIFO (``hce_sync_fifo``, ``SRC_DEPTH`` = 4
entries), and a round robin among the FIFO heads feeds the skid buffer, one event per cycle.
A stalled offer keeps its grant (as in the read-command arbiter), so the word at the skid
buffer input is stable until it is taken. An event that finds its source FIFO full is lost: the
collector pulses ``drop_o`` for the source and the engine registers count it in RAS_DROPPED
with the source's sticky bit; ``hce_disp_chk`` asserts that no event is lost. A source FIFO
fills only when its source produces more than four events while the arbiter serves the other
sources, up to six cycles; the RAS event FIFO's reader is always ready.

Latency: two eclk cycles from a pulse to the FIFO input when the arbiter is free (source FIFO,
skid buffer).

Unit bench of the engine registers and the RAS event collector: ``dv/unit/eng_regs``
(``make -C dv/unit/eng_regs CONFIG=dc`` or ``CONFIG=sb``; harness ``hce_eng_regs_tb.sv``
connects the collector's ``drop_o`` to the registers' ``ras_drop_i`` as ``hce_eng_top`` does).
``test_eng_ras_dropped``: with the collector's output held, every source of the build (state
bank per core, context store and its scrub reports, parity retries, key store and its scrub
reports, node stack and its scrub reports per core) gets ``SRC_DEPTH`` + 2 events back to back;
exactly two are lost on that source's ``drop_o``, RAS_DROPPED reads the count and the source's
sticky bit (bit 31 for the key store and the node stacks), a write clears it; once the output
runs, every kept word comes out per source in order with its RAM id, core, flags and address.
``test_eng_jobs``: JOBS_DONE against random STATUS words (``ST_RETRY`` not counted), its clear,
JOBS_IN and JOBS_ABORTED.

Timing
------

The outputs of the front end towards the clusters come from flops (issue register, abort
pulses, retry event); towards the crossings the two arbiters drive the FIFO storage directly
(one 5-to-1 mux of a 98-bit word, one 4-to-1 mux of an 87-bit command, after a round-robin
grant), and the status register, the done register, the response register and the RAS skid
buffer are flops.

The deepest logic is the selection, all in one cycle from flops (entry states, relation
matrices, lane records, residency hits, the pair hold), the cluster's ``lane_busy_o`` and the
context store's invalidation (which masks the hits of its slot at once) into the issue
register. Its logic levels, counted as AND-OR stages:

.. list-table::
   :header-rows: 1

   * - Stage
     - Logic
   * - lane state
     - free lanes (NOR2), idle cores (AND2), pair targets (AND4 with the hold), their
       8-input OR
   * - eligibility
     - order (two 16-input AND-OR reductions, in parallel with the lane state) AND placeable
       (idle core, or pair target and SHA-224/256 class)
   * - oldest-first
     - one 16-input AND-OR over the ``older`` matrix
   * - target choice
     - per entry in parallel with eligibility: residency AND target sets, a four-way
       priority select, lowest-set-bit of 8 (prefix OR)
   * - muxes
     - 16-to-1 one-hot AND-OR of the 361-bit core job, the 8-bit target and the residency bit,
       behind the fan-out buffers of the one-hot select

There is no adder and no search loop on it. ``make synth-disp`` (Yosys and OpenSTA, ASAP7 RVT
slow corner, before placement, 2500 ps, 20 % of the period as input and output delay) gives for
the dispatcher alone 39,602 cells (7,555 flops), worst setup slack 889 ps (from the
``ctx_slot_valid_i`` input through its 64:1 select into the hit mask, the target choice and the
pair-hold count; in ``hce_eng_top`` that input comes straight from the store's valid flops, so
the 20 % input delay is a margin). Before the slot valid mask and the sticky aborted bit the
figures were 37,532 cells, 965 ps from ``ctx_inval_slot_i``, and 1,419 ps on the
flop-to-issue-register path (from an entry state to the core job), whose arrival of 1,023 ps
passed 21 cells: 13 logic levels and 8 buffers of the select fan-out (not looked up again). No
registered decision stage is needed, so the bypass keeps its one-cycle latency
(``make -C dv/top TESTCASE=test_latency``: 309 aclk, target 320). The figures are before
placement (no wire load); the margin is what the routed design has to absorb.

The job FIFO's head word feeds the window write directly (relation rows: 16 compares of a 3-bit
queue and an 8-bit context; ``out_len`` zero test; the entering job's residency compare, 8 keys
of 21 bits) and, through a 16-to-1 select of the entry state, its ready. Residency drops compare
the loaded job's slot with the 8 records after the selection; record writes compare one key
with the 16 entries. Window occupancy, the pair-hold count and the event counters are
incrementers. The RAS event collector's source FIFO heads feed a 7-to-1 mux of a 24-bit word
into the skid buffer.

Assertions
----------

``hce_disp_chk`` is bound into ``hce_eng_top`` (from ``hce_top_bind.sv``). It asserts:

* every job at the job FIFO head has an id below ``DISPATCH_WINDOW``; each STATUS word reported
  by the output arbiter names a RUN entry or a STATUS entry whose ``ST_ABORTED`` word was sent,
  and ``ST_RETRY`` only a RUN entry; the window count equals the number of valid entries;
* at most one core is offered a job and the offer is held with a stable payload until taken;
* lane shadow: the checker sets a lane at each new offer (core from ``job_valid_o``, lane from
  the job) and clears it with that job's STATUS word; the dispatcher's lane assignment must
  equal the shadow plus the offer that starts, and no offer may go to a lane the shadow holds
  (at most one job per lane);
* placement, against the lane state of the cycle in which the job was chosen (the cycle before
  its offer starts; free = not busy in the cluster and not assigned): every job's lane was
  free; a job outside the SHA-224/256 class goes to lane 0 and lane 1 of its core was free as
  well; a SHA-224/256-class job goes beside a lane that held a SHA-224/256-class job, or onto a
  core whose other lane was free, on lane 0 or, only with ``ctx_resident`` set, on lane 1; it
  takes such an idle core only when no pair target existed or the pair hold was set;
* retry events come exactly with new offers of jobs whose ``retry`` bit is set and with new
  words in the dispatcher's status register of jobs whose ``ST_RETRY`` word passed and whose
  retry was not offered (never both in one cycle), carry ``RAM_STATE_BANK``, ``corr`` without
  ``uncorr``, the core of the previous attempt and the bank lane of its ``ST_RETRY`` word;
* residency: a shadow of the records (written by a saving job's or a SHA-384/512 or Keccak
  CHAIN job's ``ST_OK`` on its lane, dropped by offers to overlapping lanes, by an offer of a
  job on the same slot that may write it, and by invalidations, all
  applied when the offer starts) must hold the job's slot on the offered lane whenever an offer
  has ``ctx_resident`` set. The shadow drops a record one cycle earlier than the design needs
  to, so it also checks that no job is marked resident on a record that a job chosen one cycle
  before has just dropped; and no offer has ``ctx_resident`` set for a slot whose store valid
  bit was clear in the decision cycle;
* a lane abort goes only to a lane the dispatcher has assigned; the RAS event collector loses no
  event.

The handshake checkers on the ports of ``hce_cdc`` check the outputs of the three arbiters
(stable payload while stalled), and the common-cell binds check every round-robin arbiter
(one-hot grant, bounded wait).

Tests
-----

``dv/unit/disp`` (``make -C dv/unit/disp``, ``CONFIG=dc`` with 4 cores, 8 queues and window 16,
``CONFIG=sb`` with 1 core, 2 queues and window 4; in the suite list as ``disp.dc`` and
``disp.sb``) runs the dispatcher with the output arbiter and one stand-in cluster per core. A
stand-in takes jobs by the cluster's lane rules, ends a lane's job when the test says so (or on a
lane abort, ``ST_ABORTED``) and sends the STATUS word through an output register; the lane stays
busy until the word is taken. ``hce_disp_chk`` runs in every cycle.

* ``test_disp_random``: 600 jobs (200 with ``sb``) on every queue: one-shot SHA-256, SHA-224,
  SHA-512 and SHA3-256 jobs and session parts on four contexts (SHA-256 and SHA3-256), lane ends
  after 5 to 60 cycles with ``ST_OK``, ``ST_RETRY`` on a fifth of the first attempts (random bank
  lane), some ``ST_DATA_BUS``, queue aborts (about one per hundred jobs), context
  invalidations, output backpressure. The scoreboard checks one final STATUS word per job with
  the lane's status (or ``ST_ABORTED`` after an abort of its queue), SQ start order per queue,
  jobs on one context one at a time in order, the retried job offered again with ``retry`` set
  after exactly one retry event naming the first attempt's core and bank lane, and that pairing,
  lane-1 placement, retries and (with several cores) residency hits all occur. With ``dc``: 463
  accepts beside a running SHA-224/256 job, 119 retries with 119 events, 18 resident offers.
* ``test_disp_residency``: session parts on one context, one at a time: a later part goes to the
  lane that holds the context with ``ctx_resident`` set; a 64-bit job on the core, an
  invalidation, or a part that ends with an error leaves no residency; with several cores a
  part paired on lane 1 leaves the context there and the next part takes lane 1 of the idle
  core; a SHA3-256 session's part prefers its core over the lowest idle core; the last part of a
  fixed-output session leaves none.
* ``test_disp_retry_abort``: a job ends ``ST_RETRY`` while its word is held in the stand-in
  cluster, its queue is aborted (the lane abort is ignored, the word is fixed), then the word
  passes: the job ends ``ST_ABORTED`` after one attempt, with exactly one retry event, sent with
  its ``ST_ABORTED`` word.
* ``test_disp_res_inval``: a first part on slot 7 ends ``ST_OK`` and its word is held while the
  slot is invalidated (valid bit and report), or while only the store's valid bit clears (the
  report lagging): the next part on slot 7 is not resident; without either it is.

The bench models the store's slot valid bits (set when a saving job's lane ends ``ST_OK``,
cleared by an invalidation), and its scoreboard also takes a retry event that comes with the
``ST_ABORTED`` word of a job aborted after its ``ST_RETRY`` word passed, and fails such a job
that ends without one.

* ``test_disp_starve``: a SHA-512 job launched into a stream of SHA-256 jobs that keeps every
  core paired and refilled gets a core while at least half of the stream is still to start
  (``dc``: at cycle 245, with 118 of 160 SHA-256 jobs starting after it; ``sb``: 37 of 60).

Three mutations were run once by hand to see the checks fail: marking every restoring job
resident (``a_resident_hit`` fires), placing SHA-224/256 jobs on an idle core before a pair
target (``a_pair_first`` fires), and ``PAIR_BYPASS_MAX`` = 255 (``test_disp_starve`` fails: the
SHA-512 job starts after the whole stream). Two more were run once by hand on the retry and
residency fixes: deciding an ``ST_RETRY`` end from the abort-pending bit instead of the sticky
aborted bit (``test_disp_retry_abort`` fails: two attempts, final ``ST_OK``), and removing the
slot valid mask from the residency table (``test_disp_res_inval`` fails at
``a_resident_slot_valid``), and dropping the retry event of an aborted retry
(``test_disp_retry_abort`` fails at ``a_retry_evt_offer``). Not hit by any test: a retried
entry aborted while it waits in WAIT (it is refilled as soon as its lane is released, being
the oldest; it needs a pair hold or a race), which sends its event the same way.

At the top level, ``test_disp_pairing`` (``make -C dv/top TESTCASE=test_disp_pairing``) runs
SHA-224/256 jobs among SHA-512 and SHA3-256 jobs on up to four queues end to end, checks every
digest, and polls LANE_ASSIGNED: both lanes of a core were assigned in 1,257 of 1,416 samples
(``datacenter_rot``) and 1,118 of 1,569 (``secure_boot``). The rest of the top-level suite
passes unchanged on both configurations, with the new placement checked by ``hce_disp_chk`` in
every test. The retry path and residency run end to end in the top-level tests
``test_parity_retry``, ``test_reliability_matrix`` (retry, rewind, counters) and
``test_sessions``, ``test_ctx_residency`` (residency hits), written from the specification by
the verification side; see the test plan.

Not implemented
---------------

The dispatcher does not do the following; each is listed with what it does instead.

* FENCE: the dispatcher does not hold a FENCE job back (FENCE ordering is kept by the queue
  manager, which launches a FENCE job after the earlier jobs of its queue have completed).
* The residency match does not include the key slot or key generation of an HMAC or KMAC
  session; a resident hit skips the store's metadata check, so that check belongs to the cluster
  or the key store for resident jobs.

Verified jobs (build option VERIFY)
-----------------------------------

With ``VERIFY = 1`` a window entry of a verified job holds two assignments, the primary and
the copy, placed together (both targets reserved in one cycle, the copy on another core, a
free compare channel), issued primary first and the copy at least ``VFY_LAG`` eclk after the
primary's take; the output arbiter holds one ``hce_vfy_cmp`` compare channel per core as extra
requesters. The rules, the RESERVED placement mode, the whole-job retry and the lane aborts of
both runs are in :doc:`verify`. With ``VERIFY = 0`` nothing on this page changes.
