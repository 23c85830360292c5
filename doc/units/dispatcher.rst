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
     - job window, ordering, core assignment, engine abort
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
       (0 selects ``alg_digest_bytes``); the algorithm family for lane pairing is its ``alg``
   * - queue
     - SQ order within the queue, engine abort
   * - context user, context slot
     - serialization of jobs on one context
   * - assigned core and lane
     - lane abort, lane release when the job ends
   * - abort pending
     - the job was aborted while it was being handed to a core; the lane abort follows as
       soon as the core has taken it

Three bit matrices record the order between entries; each row is written when its entry
is allocated and the entry's column is cleared in every other row:

* ``older[i][j]``: entry ``i`` arrived before entry ``j`` (arrival order is the order the queue
  manager launched the jobs, which is SQ order within each queue);
* ``blk_queue[i][j]``: ``j`` is older than ``i`` and of the same queue;
* ``blk_ctx[i][j]``: ``j`` is older than ``i`` and both use the same context slot.

A job uses its context slot unless it is a one-shot job (first and last part, no squeeze);
CHAIN and TREE jobs use it for their cached midstate.

Selection and assignment
------------------------

An entry is eligible when it waits, no older entry of its queue still waits (jobs of a queue
start in SQ order) and no older entry on its context is in the window at all (jobs on one
context run in order, one at a time, across all queues; the older job's context is written
back before its STATUS word leaves the cluster). Among the eligible entries the oldest is
chosen (one AND-OR level over the ``older`` matrix), its core job is taken through a one-hot
AND-OR mux and loaded into the issue register together with the target core: the
lowest-numbered core whose two lanes are idle, both by the cluster's ``lane_busy_o`` and by
the dispatcher's own lane assignment (which covers the cycles before ``lane_busy_o`` rises
and after the STATUS word has left). Every job runs on lane 0; the table keeps the
algorithm, the assigned lane and the lane state needed for pairing two SHA-224/256 jobs on one
core.

The issue register offers the job to one cluster (``job_valid_o`` one-hot, shared
``job_o``) and holds it until that cluster takes it. One job is issued per cycle at most.

Bypass: a job leaving the job FIFO that would be eligible at once (no older entry of its queue
waits, no older entry on its context is in the window), while no entry in the window is
eligible, a core is free and the issue register is free or being taken, goes straight into the
issue register; its entry is allocated in the same cycle in state ISSUE, with the same relation
rows as any other entry. Oldest-first order is kept, since nothing older could start in that
cycle. The eligibility of the entering job is a compare of its queue and context against the
window's entries (the same compare that writes its relation rows), in parallel with the
window's own selection.

Latency: a job that takes the bypass is offered to its core one eclk cycle after it leaves the
job FIFO (in the cycle after the FIFO handshake); any other job after its window write and
selection, two eclk cycles or more.

An entry ends when its job's STATUS word passes the output arbiter (``done_valid_i``,
``done_job_id_i``, one cycle after the word is taken): a RUN entry, or a STATUS entry whose
``ST_ABORTED`` word was sent, becomes FREE and the lane assignment of its core is released. A
STATUS word for an entry in any other state changes neither the entry nor the window count
(the count decrements only for an entry that is freed); ``hce_disp_chk`` asserts that no such
word arrives and that the count equals the number of valid entries.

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
at one word per cycle. Each STATUS word that passes is reported to the dispatcher (one cycle later)
and counted by the engine registers.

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
     - STATUS words that passed the output arbiter (wraps)
   * - 0x20
     - JOBS_ABORTED
     - RO, write clears
     - jobs ended ``ST_ABORTED`` by the dispatcher before they ran (wraps)
   * - 0x24
     - RAS_DROPPED
     - RO, write clears
     - RAS events lost at a full source FIFO of the RAS event collector: [23:0] count
       (saturates), [30:24] sticky, one bit per source (24 + c: state-bank parity of core c,
       28: context store, 29: context-store scrub reports, 30: parity retries); a write clears
       the count and every sticky bit (an event in that cycle counts as the first)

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
   * - 0x544..0x54C
     - KEY_ZEROIZE, KEY_STATUS, KEY_PENDING
     - --
     - SLVERR (no key store)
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

Writes to the read-only registers are ignored and answered OKAY. Every other forwarded
address answers SLVERR: the rest of the engine window, any access not 32-bit aligned, and the
key registers. An event in the cycle its counter is cleared counts as the counter's first.

Injection. The engine copy of INJECT arms one target: ``par_inj_o[c]`` (``hce_ecc_inj_t`` to
cluster c's ``par_inj_i``) carries ``arm`` only while the copy names ``RAM_STATE_BANK`` and
core c; ``ctx_inj_o`` (to the context store's ``inj_i``) only while it names ``RAM_CTX``;
``key_inj_o`` and ``stack_inj_o[c]`` are the hooks of the key store and the node stacks, which
this build does not have (not connected in ``hce_eng_top``; an injection armed for them stays
armed). ``dbl``, ``bit_a`` and ``bit_b`` go to every target. The arm clears in the cycle after
the armed target reports ``par_inj_fired_i[c]``, ``ctx_inj_fired_i``, ``key_inj_fired_i`` or
``stack_inj_fired_i[c]``; a write of INJECT in the same cycle wins. A fired report of a target
that is not armed is ignored. The bus-domain copy arms the descriptor buffer and the read
buffer and is cleared by their reports; the copy of the other side keeps ``arm`` set, which is
why the CSR block reads INJECT from the side that holds the target.

Scrub control. ``scrub_o`` is the engine copy of SCRUB_CTRL, a level (``enable``,
``interval``) to the context store's scrubber.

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
  state-bank event for each retry issued), passed on with its RAM id, core and event.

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

Timing
------

The outputs of the front end towards the clusters come from flops (issue register, abort
pulses); towards the crossings the two arbiters drive the FIFO storage directly (one 5-to-1
mux of a 98-bit word, one 4-to-1 mux of an 87-bit command, after a round-robin grant), and the
status register, the response register and the RAS skid buffer are flops. The longest path
is the selection: eligibility (two 16-input AND-OR reductions), oldest-first (one 16-input
AND-OR), core choice, and the 16-to-1 one-hot mux of the 359-bit core job into the issue
register; there is no adder on it. The job FIFO's head word feeds the window write directly
(relation rows: 16 compares of a 3-bit queue and an 8-bit context; ``out_len`` zero test) and,
through a 16-to-1 select of the entry state, its ready. Window occupancy and the event
counters are incrementers. The RAS event collector's source FIFO heads feed a 7-to-1 mux of a
24-bit word into the skid buffer.

Assertions
----------

``hce_disp_chk`` is bound into ``hce_eng_top`` (from ``hce_top_bind.sv``). It asserts that
every job at the job FIFO head has an id below ``DISPATCH_WINDOW``; that each STATUS word
reported by the output arbiter names a RUN entry or a STATUS entry whose ``ST_ABORTED`` word
was sent; that the window count equals the number of valid entries; that at most one core is
offered a job and the offer is held with a stable payload until taken; that a lane abort goes
only to a lane the dispatcher has assigned; and that the RAS event collector loses no event.
The handshake checkers on the ports of ``hce_cdc`` check the outputs of the three arbiters
(stable payload while stalled), and the common-cell binds check every round-robin arbiter
(one-hot grant, bounded wait).

Not implemented
---------------

The dispatcher does not do the following; each is listed with what it does instead.

* Dual-lane pairing of two SHA-224/256 jobs on one core, refilling a free lane, unpairing:
  every job runs alone on lane 0 of a core whose two lanes are idle.
* Context affinity: the lowest-numbered free core is chosen whatever context it holds.
* FENCE: the dispatcher does not hold a FENCE job back (FENCE ordering is kept by the queue
  manager, which launches a FENCE job after the earlier jobs of its queue have completed).
* A job that ends ``ST_STATE_PARITY`` after a single-group state-bank parity error is not run
  again: the cluster's status word (with the single-group detail bit) is passed on as it is.
* Key-store and node-stack injection: their hooks (``key_inj_o``, ``stack_inj_o``) are not
  connected; there is no key store or node stack.
* The context store is not connected in ``hce_eng_top`` yet: its nets (``regs_ctx_*``,
  ``ctx_regs_*``, ``ctx_ras_evt``) are tied to 0 there, so CTX_VALID_LO/HI read 0, an
  invalidation pulse has no receiver and a RAM_CTX injection stays armed. The store has no
  separate report of the uncorrectable words its scrubber finds (``ctx_scrub_valid_i`` is tied
  0): such a word is counted through ``ctx_evt_i`` but makes no no-job error-log record.
* The clusters do not report a fired state-bank injection yet (``par_inj_fired_i`` is tied 0
  in ``hce_eng_top``): the state bank flips once per arm (its own gate), and the engine copy of
  ``arm`` stays set until software writes INJECT again.
