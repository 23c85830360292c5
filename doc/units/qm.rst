Queue manager (hce_qm)
======================

The queue manager (aclk) serves ``NUM_QUEUES`` submission/completion ring pairs in memory. It
fetches descriptors ahead into a SECDED buffer, arbitrates the queues by weighted round-robin,
validates each descriptor and sends it to the engine as a job (``hce_job_t``, with the
completion writer's job-table entry in the same cycle) or to the completion writer as a direct
completion (DESC_INVALID, DESC_BUS, DESC_ECC, ABORTED). It reserves a CQ slot for every
descriptor it hands on, applies each queue's HALT or CONTINUE policy and runs restart and
abort.

Ports are those of the unit interface (queue manager); the per-queue multi-bit ports
(``qcfg_i``, ``sq_head_o``, ``inflight_o``, ``cq_tail_i``) are unpacked arrays of queues
(``[NUM_QUEUES]``), as at the completion writer, and the per-queue single-bit ports are packed
vectors (``[NUM_QUEUES-1:0]``).

Files
-----

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``hce_qm``
     - top level: per-queue instances, completion-writer pulses per queue, engine abort,
       idle, parameter checks
   * - ``hce_qm_queue``
     - state of one queue: SQ head, grant pointer, CQ head copy, HALT, abort, CQ reservation,
       jobs in flight, launch-stage entries and their ABORTED and drop marks, prefetch flush,
       arbitration request, fetch enable and limit
   * - ``hce_qm_fetch``
     - prefetch: burst size and address per queue, round-robin AR issue, R capture, slot
       pointers, per-slot RRESP and FENCE flag, assembly register and head of the buffer bypass
   * - ``hce_qm_desc_buf``
     - descriptor buffer: one ``hce_ecc_ram_2p`` bank per beat, one-shot injection gate and
       its open flag for the bypass, merged ECC event
   * - ``hce_qm_arb``
     - weighted round-robin arbiter, work-conserving (credit per queue, dropped at the end of
       a round)
   * - ``hce_qm_launch``
     - WRR grant against launch credits, 2-cycle buffer read or buffer bypass, decode, launch
       FIFO, marks at the FIFO head, job and direct-completion ports, job-id free list
   * - ``hce_qm_decode``
     - descriptor validation and status priority (combinational)
   * - ``hce_qm_pkg``
     - detail codes, pipeline side information, launch entry

Data flow
---------

Doorbell to AR: the SQ tail is read straight from its CSR register on ``qcfg_i`` (the
``sq_tail_wr_i`` pulse is not needed: the tail only moves forward while a queue is enabled, so
a request computed from an older tail is only smaller). ``hce_qm_fetch`` takes the submitted
count (tail - fetch pointer, a 12-bit difference of two flops) in the same cycle, so the request
reaches the AR register in the first cycle with the new tail and ``desc_ar_valid_o`` is high in
the next one (1 cycle). The ring-end and page-end bounds and the 48-bit address are registered
from the fetch pointer, which moves only at an issue or a reset.

Prefetch. Each queue owns ``PREFETCH_PER_QUEUE`` (4) slots of the buffer (slot = queue * 4 +
i). Three slot pointers with a wrap bit (allocated, filled, consumed) give the descriptors in
flight (allocated - filled) and buffered (filled - consumed); their sum never exceeds 4. A
queue that may fetch (enabled, engine enabled or aborting, no prefetch flush or ring reset
pending) asks for

  n = min(submitted entries, free slots, entries to the ring end, entries to the 4 KiB page end,
  16 / BEATS)

descriptors as one INCR burst of n * BEATS beats (BEATS = 512 / AXI_DATA_W: 4 at 128 bits,
8 at 64 bits). With 128-bit AXI a contiguous run of four is one burst; with 64-bit AXI the
engine's 16-beat burst limit makes it two. ARID is ``{IDC_DESC, queue}``. The request register
of a queue (ring-end and page-end bounds, address) is not used in the cycle after its issue or
its reset (it is stale then); a round-robin arbiter (``hce_rr_arb``) picks one queue per cycle
into the AR register.

R capture. R beats of one queue return in order (one ID per queue); beats of different queues
may interleave. The beat is registered at the unit boundary (the AXI port mux routes R without a
register), then written into bank ``beat`` of the queue's fill slot; the per-queue beat
counter marks the descriptor complete after its last beat (RLAST is not needed and is checked
by the bound AXI checker). The first non-OKAY RRESP of the descriptor's beats and its FENCE
flag (beat 0) are kept in flops per slot. The FENCE flag of a beat 0 that came with SLVERR or
DECERR is kept clear: AXI leaves that beat's data undefined, and the descriptor completes
DESC_BUS without waiting for the earlier records of its queue. ``desc_r_ready_o`` is always
high: every beat has a slot.

Descriptor buffer. One SECDED RAM bank per beat (``hce_ecc_ram_2p``, NUM_QUEUES * 4 words of
AXI_DATA_W bits), so a descriptor is written one beat per cycle and read whole in one access
(2-cycle latency: RAM and registered correction). Injection: while ``inj_i.arm`` is high, the
first beat written from the cycle after arm rose takes the flip (in whichever bank) and
``inj_fired_o`` pulses; a gate keeps the other banks from firing on the same arm. The arm is
also registered so that the gate's open flag (armed in the previous cycle and not fired yet,
flops only) can stop the buffer bypass without a path from the injection input into the
grant. Scrubbing: an ``hce_scrub_ctl`` (``scrub_i`` from the CSR block's SCRUB_CTRL) walks the
slots; a scrub read reads all banks at one slot in a cycle without a descriptor read and
without a beat write to that slot, and its result never reaches ``rd_valid_o``; a corrected
slot is written back (all banks) in a cycle without a beat write, unless a beat of the slot was
written in between; an uncorrectable slot is reported on ``scrub_uncorr_o`` with address slot *
BEATS (a no-job error-log record) by the scrub controller's report rule (:doc:`common`, Background scrub controller): the find is
held while a job may still read the word, dropped when a job reads it (that job's record is the
one), reported when a user write replaces the word or a scrub read finds it no longer live (the next prefetch into the slot); a descriptor read (``rd_en_i``) is
the user read, and the job-seen slot keeps a slot whose read gave DESC_ECC from a later report. A per-bank flag per slot records beats written since reset;
scrub-read events of never-written beats are dropped (the RAM has no reset). A write-back never
takes an injected flip. ``evt_o`` merges the banks' events (OR of corrected
and of uncorrectable; address = slot * BEATS + lowest bank with an event), registered: two
corrected words of one descriptor count as one event.

Arbitration. A queue requests when it is enabled, has a head descriptor (buffered, or offered by
the buffer bypass, see Buffer bypass) and a free CQ reservation, no prefetch flush or ring
reset is pending, and either is aborting or (engine enabled, not halted, and for a FENCE head
no earlier record pending).

``hce_qm_arb`` is a work-conserving weighted round-robin arbiter with a credit per queue. At
the start of a round every queue's credit is loaded with its weight (CTRL bits 15:8, 0 read as
1). Each pick goes round-robin (from the queue after the last one granted) to the next
requesting queue that has credit left and costs it one credit, so the grants of the queues
interleave within a round. The round ends as soon as no requesting queue has credit left: a
queue without a request (no eligible head descriptor, no CQ room, empty, halted, disabled or
held by a FENCE) never holds a round open, whatever credit it has. The pick that ends a round
is made among all requesting queues and starts the next one; the reload sets every credit to
its weight, so credit a queue did not use is dropped, never carried into the next round. So a
grant is made in every cycle in which a queue requests and the launch stage has a credit (the
bound checker asserts it on the arbiter's request port), and no queue waits for another that
has nothing to launch. ``dv/formal/hce_qm_arb`` proves the grant properties and work
conservation by k-induction (``dv/formal/run.sh``).

Inline requester (build option ``INLINE_EN``, :doc:`inline`, Job creation). The inline unit's
job offer is requester ``NUM_QUEUES`` of the same arbiter, after the queues, with the WRR
weight of the offered job's profile (0 read as 1); it requests while offered and the engine
is enabled. Its grant reads no descriptor and costs a launch credit like any grant: the entry,
built from the offer (a one-shot job, not counted, the packet index as tag and SQ index), is
carried beside the two descriptor-read stages and enters the launch FIFO two cycles after the
grant, so entries stay in grant order and the bypass rule (no buffer read in flight) covers it.
It leaves on ``job_o`` with a job id and the job-table write, whose ``jt_wr_inl_o`` and
``jt_wr_pkt_o`` mark it; it moves no queue state (no CQ reservation, SQ head, launch-stage
count, completions-outstanding count or mark). Its job id comes back on ``cw_job_free`` with its
STATUS word (merged by the inline route). Without the option the arbiter has ``NUM_QUEUES``
requesters, as before.

Shares. Among queues that request throughout (backlogged: the launch stage is the bottleneck
and every prefetch buffer stays filled), every round of sum-of-weights launches holds exactly
each queue's weight, for every weight 0 to 255 (``test_qm_wrr_rounds``; at the top level
``test_wrr_share`` with the tolerance given there). A queue whose descriptor reads are its
bottleneck (its four-entry prefetch runs dry within its round) launches what it has and gives
up the rest of its round; the others go on, so each supply-limited queue keeps the rate its
supply allows beside queues of any weight (``test_wrr_work_conserving``: a weight-1 queue keeps
at least 90 % of its rate alone beside a supply-limited weight-32 queue; measured 37.4 against
37.7 records per 1,000 aclk at Datacenter-RoT and 35.7 against 37.4 on Secure-boot, ``make -C
dv/top TESTCASE=test_wrr_work_conserving``) and shares between
supply-limited queues follow their supply, not their weights. A queue waits at most for the
rest of the round (the others' weights) plus one round-robin pass. The grant path is the 8-input
pick on registered credit flags; credits are 8-bit counters updated at the edge. A grant is
used only while the launch stage has a credit (4 credits = the launch FIFO depth), so every
buffer read finds a FIFO entry.

Launch. Grant in cycle t, buffer data in t+2, decode into the launch FIFO at the end of t+2, on
``job_o`` or ``dcpl_o`` from t+3; a grant of a buffer-bypass head (below) is on ``job_o`` or
``dcpl_o`` from t+1. Entries leave in grant order, so jobs of a queue start in SQ order and
direct completions keep their place. A counted entry (granted while its queue was not aborting)
that reaches the FIFO head and has not been offered yet follows its queue's mark (see HALT and
abort): ABORTED (it leaves on ``dcpl_o`` with status ABORTED, detail 0), drop (it leaves the
FIFO in that cycle without output and returns its CQ reservation) or none. Once an entry has
been offered on ``job_o`` or ``dcpl_o`` its valid and payload are held until the transfer. A job
leaves only with a job id: the next free id (lowest of the free list) waits in a register, so
``job_o`` is stable while stalled.
``jt_wr_*`` pulses with the job transfer. ``cw_job_free`` returns an id.

Completions outstanding (``inflight_o``, QREG_STATUS bits 15:8). Per queue, the count of
descriptors that have left the queue manager, as a job on ``job_o`` or as a direct completion
(DESC_INVALID, DESC_BUS, DESC_ECC, ABORTED before launch) on ``dcpl_o``, whose completion
record has not had its BRESP yet: +1 in the cycle of the transfer, -1 on the queue's
``cw_cpl_done`` pulse (the completion writer pulses it once per record, written or failed).
Together with the SQ head, which counts every descriptor that has left, QREG_STATUS idle
(``inflight == 0`` and SQ head = SQ tail) is therefore set only when every submitted descriptor
of the queue has its completion record written (or its record write failed): a direct completion
waiting in the completion writer counts, so no record of the queue can land after software has
seen idle. Entries still in the launch stage have not moved the SQ head and keep idle clear as
well.

Buffer bypass. Beats 0 to BEATS-2 of the descriptor being written are also kept in one assembly
register in ``hce_qm_fetch`` (BEATS-1 beat registers for all queues). The run is good while only
beats of that descriptor arrive: a later beat of another queue would overwrite a position (its
beat 0 starts a new run), a reset of the queue ends it, and so does any beat written while the
injection gate is open. In the cycle of the last beat's buffer write (the cycle after the beat
reached the unit), the descriptor is offered as its queue's head (``head_byp``) when the run is
good, the gate is not open, the queue has no other descriptor buffered (so this slot is its
head) and no buffer read of the launch stage is in flight. The head's FENCE flag is already in
its slot flop (beat 0 was written earlier) and its RRESP is the one just accumulated with the
last beat. All these conditions are flops, so the grant path only gains an AND term. A grant of
a bypass head does not read the buffer: the descriptor (the assembly register and the last
beat's R register, the value being written into the buffer) is decoded with side information
indexed by the R register's queue, not by the grant, and the entry enters the launch FIFO at the
end of the grant cycle, on ``job_o`` or ``dcpl_o`` from the next cycle. One decoder serves both
paths; its input is the buffer data while a read completes (a flop select), else the bypass
descriptor. As a bypass is offered only with no buffer read in flight, at most one entry reaches
the FIFO per cycle and entries stay in grant order. The descriptor is still written into the
buffer and its slot consumed as for any grant; a head that is not granted in the bypass cycle is
read from the buffer later. Injection and the bypass: a descriptor any of whose beats was
written while the injection gate was open never bypasses the buffer, so the word that takes a
flip is always read back through the SECDED decoder (corrected and counted, or DESC_ECC);
descriptors written while the gate is closed (no injection armed, or the armed one has fired)
may bypass, and their buffer copies are then not read (a flip can only be injected at a write,
so those copies are never flipped).

Timing. Per aclk stage: the fetch request (a 12-bit difference, 3-bit minimums, the 8-input AR
pick and the mux of the registered address into the AR register), the address register (48-bit
base plus an 18-bit offset), the grant (8-input WRR pick on registered credit flags, mux of the
head slot; the bypass adds one AND term of flops per queue to the request), the decode (OR
trees of the reserved fields and 8-bit compares) between the registered RAM output or the
bypass registers (a 2:1 mux selected by a flop) and the FIFO, with the FIFO write enable from
the grant (the TREE source-length check adds a 13 x 7-bit multiply and a 32-bit compare to the
decode, in parallel with its other checks), the FIFO head
(an 8:1 mux of the queue marks into the port valids) and the CQ room
flags (a 12-bit four-operand sum modulo the ring, registered). No loop searches a RAM.
``syn/synth_unit.sh hce_qm rtl/qm/qm.f aclk`` (Datacenter-RoT parameters, ASAP7 RVT slow
corner, 2000 ps, before placement; ``make synth-qm``) meets timing with the work-conserving
arbiter and the CHAIN/TREE decode rules: +189 ps worst slack, 135,719 cells (24,773 flops); the
worst path runs from the unit input ``eng_enable_i`` (400 ps input delay) through the launch
grant and the buffer's port sharing to ``inj_fired_o`` (400 ps output delay); the worst path
into a register (the ring size through the fetch request into the AR register) has +314 ps, and
no decode path (with the TREE multiply) is among the worst endpoints. With the borrowing WRR
arbiter and the earlier decode the figures were +104 ps and 135,808 cells.

CQ reservation
--------------

Each grant reserves one CQ record (``resv`` per queue, released by ``cw_cpl_done`` or by a
dropped launch-stage entry). A queue
may be granted only while

  records in the CQ (cq_tail - cq_head) + records pending (resv) < CQ entries - 1

so a completion never waits for ring space and a full CQ blocks only its own queue. The room
is registered as two flags, room for one and room for two; in the cycle after a grant of the
queue the second applies, so back-to-back grants are exact.

Software may take a record as soon as it is in memory, before the record's BRESP reaches the
completion writer, and write CQ_HEAD past it; CQ_HEAD is then ahead of ``cq_tail`` by the
records being written, which are still counted in ``resv``. The occupancy (cq_tail - cq_head
+ resv) is therefore exact modulo the CQ size and never reaches it, so it is computed modulo
the ring: a head ahead of the tail does not read as a full CQ, and such a queue keeps its WRR
round. The completion writer moves ``cq_tail`` in the cycle of the matching ``cw_cpl_done``
pulse (both at the record's BRESP), one cycle before ``resv`` drops; the pulse is subtracted in
that cycle, so the sum is exact in every cycle. Software never moves CQ_HEAD past a record that
is not in memory.

Validation and status
---------------------

Status priority: ABORTED (queue aborting at the grant, or the entry took an abort mark),
DESC_BUS (a beat had SLVERR or DECERR; detail = the first non-OKAY RRESP of the descriptor's
beats), DESC_ECC (uncorrectable buffer error; detail = buffer slot, queue * 4 + i),
DESC_INVALID (detail below), else OK.

Tag of a descriptor whose read returned SLVERR or DECERR on any beat, or that has an
uncorrectable buffer error: its words cannot be trusted (AXI leaves the data of an error beat
undefined; the tag is 0 whichever beat failed, so software sees one rule), so the completion
(DESC_BUS, DESC_ECC, or ABORTED when the queue is aborting or the entry took an abort mark)
carries tag 0 and software identifies the descriptor by its SQ index, which comes from the
queue manager's own pointer and is always exact. The error-log record of the completion carries
the same tag 0. The decode forces the tag to 0 from the slot's RRESP flag (carried with the
grant; for a bypass head, the RRESP accumulated up to its last beat) and the uncorrectable flag
of the buffer read (never set for a bypass head, which is not read from the RAM); no other
field of such an entry is used, as it never becomes a job.

DESC_INVALID detail codes (the first failing check is reported):

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Code
     - Check
   * - 1
     - byte 3 (reserved) not zero
   * - 2
     - bytes 6-7 (reserved) not zero
   * - 3
     - byte 2 bits 7:6 (reserved flags) not zero
   * - 4
     - byte 1 bits 7:4 (reserved) not zero
   * - 5
     - operation not HASH, HMAC, KMAC, CHAIN or TREE
   * - 6
     - algorithm 6 or 7 (not defined)
   * - 7
     - algorithm not allowed for the operation: HMAC needs SHA-2; KMAC needs cSHAKE128 or
       cSHAKE256; CHAIN and TREE take any algorithm except cSHAKE (their auxiliary buffer holds
       the template); HASH takes any
   * - 8
     - illegal flags: XOF without KMAC; SQUEEZE with FIRST, or SQUEEZE for an algorithm that
       is not an XOF (HASH with SHAKE/cSHAKE, or KMAC with XOF); CHAIN or TREE not one-shot
       (FIRST and LAST set, SQUEEZE clear)
   * - 9
     - context slot >= NUM_CONTEXTS where a context is used: CHAIN, TREE, SQUEEZE, and every
       session part that is not one-shot (FIRST and LAST not both set)
   * - 10
     - key slot >= NUM_KEYS for HMAC and KMAC
   * - 11
     - out_len above the digest size for a fixed-output mode (every algorithm except
       SHAKE/cSHAKE, and every operation except KMAC); 0 selects the digest size
   * - 12
     - source, destination or auxiliary address at or above 2^48
   * - 13
     - parameter bytes 48-63 not zero for HASH, HMAC or KMAC
   * - 14
     - a CHAIN or TREE rule of the descriptor rules (programming page) broken. CHAIN: steps
       0; counter width not 1..4; ``ctr_off0 + ctr_width`` above the template length
       aux_len0, or ``ctr_off1`` not 0xFF and ``ctr_off1 + ctr_width`` above it; fb_len not
       1..digest bytes, or ``fb_off + fb_len`` above aux_len0; aux_len0 0 or above one block
       with its padding (55 for SHA-224/256, 111 for the SHA-512 family, rate - 1 for SHA-3
       and SHAKE); aux_len1 or src_len not zero; reserved bytes 54-55 or 60-63 not zero.
       TREE: leaf count not 1..4096; node_len not 1..digest bytes; src_len not leaf count x
       node_len; ``child_off + 2 node_len`` above aux_len0; height_off not 0xFF and not below
       aux_len0; index_off not 0xFF and ``index_off + 4`` above aux_len0; aux_len0 0 or above
       two blocks with the padding (119 for SHA-224/256, 239 for the SHA-512 family) or one
       rate block less one (SHA-3, SHAKE); out_len neither 0 nor node_len; aux_len1 not zero;
       scratch address not 64-byte aligned or at or above 2^48; reserved byte 50 not zero
   * - 15
     - KMAC with aux_len0 not zero (the customization string S is aux_len1 bytes; N is the
       fixed "KMAC")

The TREE product ``leaf_count x node_len`` is a 13 x 7-bit multiply in the decode (exact for
every leaf count and node length in range; out of range, the check fails on them anyway).

The job-table entry carries the resolved output length (0 -> the digest size of the algorithm,
as the dispatcher resolves it; node_len for TREE, the root's length).

HALT, restart, abort, disable
-----------------------------

- HALT stops issuing the queue's descriptors. It is set by ``cw_err`` for a queue with the HALT
  policy, by ``cw_halt`` (record write failed, any policy) and by a direct error completion
  (DESC_INVALID, DESC_BUS, DESC_ECC) of a HALT queue as it leaves on ``dcpl_o``. From the next
  cycle on no descriptor of the queue leaves the queue manager: the arbiter grants none, and the
  entries of the queue that were granted but not yet offered on ``job_o`` or ``dcpl_o`` are
  marked to be dropped. A dropped entry leaves the launch FIFO without output and returns its
  CQ reservation; it stays submitted (the SQ head, which counts only descriptors that have
  left, does not pass it). Once the launch stage holds nothing of the queue and its descriptor
  reads have returned, the queue's prefetch buffer is flushed and the grant and fetch pointers
  are set to the SQ head, so the dropped descriptors and the ones behind them are read again
  from the ring, in SQ order. Descriptors prefetched but not granted are kept when nothing was
  dropped.
- The window of a halt. Errors are reported from completions: ``cw_err`` pulses when the
  completion writer writes the failing job's record. Every job of the queue that left on
  ``job_o`` from the failing job's own launch up to and including the cycle of that pulse was
  issued before the error was known; those jobs (at most DISPATCH_WINDOW - 1, the job-id pool)
  run and complete normally, and their own errors are reported as usual.
  For a direct error completion the window is empty: nothing granted behind it leaves. One
  entry may leave after the halt: a job or direct completion that was already offered on its
  port and waiting for ready in the cycle the halt took effect, since a valid/ready offer is
  not withdrawn.
- Restart resumes with the SQ head (the first descriptor that has not left). A restart during
  an abort is ignored here. The same pulse goes to the completion writer, which reopens a CQ
  closed by a failed record write (also during an abort) at CQ_TAIL with the phase of that
  entry's pass (write DMA page, Record-write errors). An error completion of a job launched
  before the halt (ABORTED included) that arrives after the restart applies the HALT policy
  again, so software restarts once no job is in flight.
- Abort: every descriptor from the SQ head up to the tail seen at the abort completes ABORTED
  (prefetched ones and those still in memory, fetched for their tag), ignoring halt and FENCE.
  The queue's entries that were granted but not yet offered are marked ABORTED in the abort's
  cycle, so from the next cycle no job of the queue leaves (a job already offered on ``job_o``
  goes out). ``eng_abort_*`` carries the queue's bit to the engine from the next cycle, or,
  when a job of the queue is offered on ``job_o`` then, from the cycle after that job's
  transfer, so the abort reaches the engine behind every job of the queue that left. When the
  last entry has been granted the queue is halted. An error halt while the abort runs drops
  nothing.
- Clearing the queue's enable stops fetching and launching as a halt does. In the cycle the
  register falls the queue's entries that were granted but not yet offered on ``job_o`` or
  ``dcpl_o`` (a grant made in that cycle included) are marked to be dropped: from the next
  cycle no descriptor of the queue leaves the queue manager, except one job or direct
  completion that was already offered and waiting for ready in that cycle (a valid/ready offer
  is not withdrawn). A dropped entry leaves the launch FIFO without output and returns its CQ
  reservation. The arbiter grants nothing of a disabled queue, so no prefetched descriptor is
  launched later, whatever the engine enable does. An abort in progress has marked all of the
  queue's entries ABORTED, so a disable then drops nothing and they leave as ABORTED
  completions; the disable ends the abort at once. Once the queue's descriptor reads have
  returned and the launch stage holds nothing of it, its ring state is reset (SQ head, grant
  and fetch pointers 0, slots empty, HALT cleared, the CQ head copy follows the register). The reset is pending from the
  disable until then, also when the enable is set again first: meanwhile the queue neither
  fetches nor requests a grant, the beats of the reads in flight at the disable land in its
  slots and the reset drops them, SQ_HEAD keeps its value until the reset, and a HALT set
  meanwhile (an error completion of a job launched before the disable) is cleared by it. An
  abort written after the enable is set again and before the reset runs after it, from SQ
  index 0 up to the tail seen at the abort. Reservations of records still to be written and
  jobs in flight are kept until they complete. Software that must know which
  descriptors left freezes launches first (engine enable cleared), waits until SQ_HEAD is
  stable and then disables the queue: no descriptor from that SQ head on leaves, except a job
  already offered to a stalled engine (see Known limits).

Top-level shares. ``test_wrr_share`` (``make -C dv/top``) keeps queues of weights 0, 2, 5, 8
(Secure-boot 0, 4) backlogged with identical one-block SHA-256 jobs and counts each queue's
completion records over 12 (16) whole rounds after two rounds of warm-up. Its tolerance per
queue is 2 x weight (one round's weight at either end of the window) + ceil(DISPATCH_WINDOW x
weight / sum of weights) (its part of the jobs in flight, which complete after the window) + 2
(reordering of completions across cores and lanes). The shortfall once seen there (the
weight-8 queue about 16 % below its share) came from the CQ room rule before the modulo
occupancy (CQ reservation): the test's driver takes each record from memory as soon as it
lands and writes CQ_HEAD before the record's BRESP has moved CQ_TAIL, so CQ_HEAD ran ahead of
the tail, the old unsigned occupancy read as a full CQ and the heavy queue gave up the rest of
its round; a probe of the launches at the queue manager's job port showed rounds of three or
four launches of the weight-8 queue instead of eight (25 % fewer launches over the test on the
source before that rule, 72 of 96 records). With the modulo occupancy the test's windows hold
exactly each queue's share on both configurations (96 of 96 and 64 of 64 records, seed 1),
with no borrowing, since the engine, not the descriptor reads, is the bottleneck there.

Known limits
------------

- Latency on the doorbell-to-completion path: 1 cycle from the new tail to the AR and 2
  cycles from the descriptor's last R beat to ``job_o`` through the buffer bypass (R register;
  buffer write, grant and decode into the launch FIFO; measured in ``test_qm_prefetch``), 5
  cycles through the buffer (R register, buffer write, grant, 2-cycle buffer read, launch
  FIFO). The launch FIFO register is kept: without it the decode would run into the job port
  and the queue state in one cycle. The bypass serves a descriptor whose beats arrive in one
  unbroken run, of a queue with nothing buffered, while no buffer read is in flight and no
  injection is armed; otherwise the descriptor takes the buffer path.
- WRR shares are the weights only among backlogged queues: a queue whose descriptor reads
  cannot keep its prefetch filled gets what its supply allows and drops the rest of its
  round's credit (work conservation, see Arbitration), so a heavy queue with a slow memory
  gets less than its weight while others have descriptors.
- A disable (like a halt) lets one job already offered on ``job_o`` and waiting for ready
  leave. That job is at the SQ head (the head counts only descriptors that have left), so
  software that freezes the engine, reads a stable SQ_HEAD and then disables the queue may still
  see the descriptor at that SQ_HEAD complete if the dispatcher was not taking jobs; every later
  one is dropped.
- A halt that drops granted descriptors reads them again from the ring; software must not
  change SQ entries between the SQ head and the tail (they are owned by the engine).
- Jobs of an aborted queue that are already in the job FIFO when the engine receives the abort
  are not covered by the abort message unless the dispatcher applies it to later arrivals.
- Two corrected words of one descriptor read count as one corrected event.

Verification
------------

``dv/unit/qm`` (cocotb, Verilator with assertions, ``make`` and ``make CONFIG=sb``; the harness
``tb_hce_qm`` packs the per-queue arrays) drives the queue manager with a Python
descriptor-read responder (random AR ready and latency, in-order beats per ID with interleaving
across IDs, SLVERR/DECERR on chosen descriptors from one beat on, often the beat that holds the
tag, with random non-zero data on every erroring beat, optionally with chosen bits set), an
engine and completion-writer model and a scoreboard that checks every descriptor leaves once,
in SQ order, unchanged, with the status, detail and tag of the specification's rules
(``qm_model.py``). Every test logs how many grants took the buffer bypass and how many a
buffer read. Tests: basic traffic, WRR shares, prefetch bursts, depth and latency (both launch
paths used), CQ reservation, validation (directed per detail code and random mutations), bus
errors (a DESC_BUS completion carries tag 0 and the first error response as detail; a beat 0
that fails with the FENCE bit set in its data is not fenced), ECC injection (a DESC_ECC
completion carries tag 0; a single flip is counted as corrected, which fails if the flipped
descriptor bypassed the buffer), HALT/CONTINUE and restart (the scoreboard checks in every
cycle that no job or DESC_* completion of a halted queue is offered, and accepts the refill
from the SQ head after a halt), abort (with failing descriptor reads in the aborted backlog:
their ABORTED completions carry tag 0), job ids and ``inflight_o``, reset under traffic,
FENCE, queue disable (``test_qm_disable``: entries granted and not offered, behind an offered
job and with the job ids used up, are dropped, nothing leaves after the disable but a held
offer, the ring state resets with no reservation left, and the queue runs again on a 4-entry
CQ; in the round with the job ids used up the other queues drain first, as the
work-conserving arbiter would otherwise fill the launch stage with their entries), a queue
enabled again while a descriptor read is held for 1,500 cycles (``test_qm_reenable``: after a
disable, an abort and a disable, and a disable during the prefetch flush of a halt, no
descriptor read and no output of the queue until new descriptors are submitted, SQ head 0 and
HALT clear after the reset, then new descriptors complete; and a restart during that flush:
the dropped descriptors leave only after the held read has returned), and WRR
rounds (``test_qm_wrr_rounds``: weights 1:3:8:15, a set over all queues with 40, and one with
255, each with the launch and with the descriptor reads as the bottleneck, and with the launch
as the bottleneck while software takes each record from memory before its BRESP, so CQ_HEAD
passes the tail; with the launch as the bottleneck every round of sum-of-weights launches holds
exactly each queue's weight; with the descriptor reads as the bottleneck the shares follow the
supply and every queue has at least one launch per round), completions outstanding
(``test_qm_job_ids``: ``inflight_o`` equals the model's
count of jobs and direct completions without a record BRESP in every cycle, with every fifth
descriptor invalid). Bound
checkers (``hce_qm_bind.sv``): handshakes on every port, the AXI4 manager checker on the
descriptor read channel, one-hot grants, grants only to candidates and the wait bound of the
launch arbiter, a bypass grant only with no buffer read in flight and at most one bypass head
(that of the R register's queue), launch FIFO, launch credits, job-id pool and each queue's
launch-stage counts; on the arbiter's request port, a grant in every cycle with a request and
a wait of at most N x 2^8 grants to others.
