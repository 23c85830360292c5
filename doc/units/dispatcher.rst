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
     - collects the clusters' state-bank parity events into the RAS event FIFO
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
one at a time, with a registered response one eclk cycle after the request. Offsets are from
``ENG_REG_BASE`` (0x800).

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
     - state-bank parity events lost at a full pending count of the RAS event collector
       (wraps; see RAS events)

Writes to the read-only registers are ignored and answered OKAY. Every other forwarded
address answers SLVERR: the rest of the engine window, any access not 32-bit aligned, and the
key and context registers (``REG_KEY_ZEROIZE`` to ``REG_CTX_VALID_HI``): there is no key
store or context store to answer them. An event in the cycle its counter is cleared
counts as the counter's first.

RAS events
----------

Each cluster reports state-bank parity events as one-cycle pulses without a ready
(``corr``, ``uncorr`` or both, with a lane address). ``hce_ras_evt_arb`` sends them round
robin among the cores into the RAS event FIFO as ``hce_ras_evt_t`` (``RAM_STATE_BANK``, the
core, the event), through a skid buffer. Per core it keeps:

* an offer register: the event offered to the round-robin arbiter. It changes only when it is
  taken, so the offered payload is stable while the skid buffer is not ready; a stalled offer
  keeps its grant the same way as in the read-command arbiter;
* pending counters: one count of corrected and one of uncorrectable events
  (``PEND_CNT_W`` = 4 bits each), with the lane address of the latest event counted.

A pulse goes straight into the offer register when that register is free (empty, or taken in
this cycle) and nothing is pending; otherwise it increments the pending counts of the flags it
carries. A free offer register loads from the pending counters before a new pulse: the loaded
event has ``corr`` set if the corrected count is non-zero and ``uncorr`` set if the
uncorrectable count is, and each of those counts is decremented. The RAS unit adds one per flag
of every event it receives, so its counters see every event; what is reduced is only the lane
address of events that waited in the pending counters (the latest one is sent; the RAS unit does
not record it). A count that is at its maximum (15) stays there and the event is lost: the
collector reports it on ``drop_o`` and the engine registers count it in RAS_DROPPED;
``hce_disp_chk`` asserts that no event is lost. Reaching the maximum needs 15 more events of one
core while its offer waits; every event ends a job lane, so the rate is far below the drain
rate of the skid buffer and the RAS event FIFO, whose reader is always ready.

Latency: two eclk cycles from a pulse to the FIFO input when the core has nothing pending
(offer register, skid buffer).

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
counters are incrementers. The RAS event collector's offer registers feed a 4-to-1 mux into the
skid buffer; its pending counters are 4-bit up/down counters.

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
* State-bank parity injection: ``par_inj_i`` of the clusters is tied off, since no injection
  path crosses to the engine domain.
