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
     - state of one queue: SQ head, doorbell tail copy, CQ head copy, HALT, abort, CQ
       reservation, jobs in flight, arbitration request, fetch enable and limit
   * - ``hce_qm_fetch``
     - prefetch: burst size and address per queue, round-robin AR issue, R capture, slot
       pointers, per-slot RRESP and FENCE flag
   * - ``hce_qm_desc_buf``
     - descriptor buffer: one ``hce_ecc_ram_2p`` bank per beat, one-shot injection gate,
       merged ECC event
   * - ``hce_qm_launch``
     - WRR grant against launch credits, 2-cycle buffer read, decode, launch FIFO, job and
       direct-completion ports, job-id free list
   * - ``hce_qm_decode``
     - descriptor validation and status priority (combinational)
   * - ``hce_qm_pkg``
     - detail codes, pipeline side information, launch entry

Data flow
---------

Doorbell to AR: the SQ tail is read straight from its CSR register on ``qcfg_i`` (the
``sq_tail_wr_i`` pulse is not needed: the tail only moves forward while a queue is enabled, so
a request computed from an older tail is only smaller); ``hce_qm_fetch`` registers the queue's
request from it and issues the AR one cycle later: ``desc_ar_valid_o`` is high 2 cycles after
the first cycle with the new tail.

Prefetch. Each queue owns ``PREFETCH_PER_QUEUE`` (4) slots of the buffer (slot = queue * 4 +
i). Three slot pointers with a wrap bit (allocated, filled, consumed) give the descriptors in
flight (allocated - filled) and buffered (filled - consumed); their sum never exceeds 4. A
queue that may fetch (enabled, engine enabled or aborting) asks for

  n = min(submitted entries, free slots, entries to the ring end, entries to the 4 KiB page end,
  16 / BEATS)

descriptors as one INCR burst of n * BEATS beats (BEATS = 512 / AXI_DATA_W: 4 at 128 bits,
8 at 64 bits). With 128-bit AXI a contiguous run of four is one burst; with 64-bit AXI the
engine's 16-beat burst limit makes it two. ARID is ``{IDC_DESC, queue}``. The request register
of a queue is not used in the cycle after its issue or its reset (it is stale then); a
round-robin arbiter (``hce_rr_arb``) picks one queue per cycle into the AR register.

R capture. R beats of one queue return in order (one ID per queue); beats of different queues
may interleave. The beat is registered, then written into bank ``beat`` of the queue's fill
slot; the per-queue beat counter marks the descriptor complete after its last beat (RLAST is
not needed and is checked by the bound AXI checker). The first non-OKAY RRESP of the
descriptor's beats and its FENCE flag (beat 0) are kept in flops per slot. ``desc_r_ready_o``
is always high: every beat has a slot.

Descriptor buffer. One SECDED RAM bank per beat (``hce_ecc_ram_2p``, NUM_QUEUES * 4 words of
AXI_DATA_W bits), so a descriptor is written one beat per cycle and read whole in one access
(2-cycle latency: RAM and registered correction). Injection: while ``inj_i.arm`` is high the
first beat written takes the flip (in whichever bank) and ``inj_fired_o`` pulses; a gate keeps
the other banks from firing on the same arm. ``evt_o`` merges the banks' events (OR of corrected
and of uncorrectable; address = slot * BEATS + lowest bank with an event), registered: two
corrected words of one descriptor count as one event.

Arbitration. A queue requests when it is enabled, has a buffered head descriptor and a free CQ
reservation, and either is aborting or (engine enabled, not halted, and for a FENCE head no
earlier record pending). ``hce_wrr_arb`` grants one queue per cycle with the queue's weight
(accepted grants per turn, 0 read as 1); a grant is used only while the launch stage has a
credit (4 credits = the launch FIFO depth), so every buffer read finds a FIFO entry. A queue
that has no buffered descriptor at its turn loses the rest of the turn: weights up to
``PREFETCH_PER_QUEUE`` are exact whenever the job port is the bottleneck; a larger weight is
honoured only while the refill of the queue's buffer keeps up within its turn.

Launch. Grant in cycle t, buffer data in t+2, decode into the launch FIFO at the end of t+2,
on ``job_o`` or ``dcpl_o`` from t+3. Entries leave in grant order, so jobs of a queue start in
SQ order and direct completions keep their place. A job leaves only with a job id: the next
free id (lowest of the free list) waits in a register, so ``job_o`` is stable while stalled.
``jt_wr_*`` pulses with the job transfer. ``cw_job_free`` returns an id; a table of the queue of
each id keeps ``inflight_o`` per queue.

Timing. Per aclk stage: the request registers (ring arithmetic of 12 bits, 48-bit base plus
an 18-bit offset), the grant (8-input WRR, mux of the head slot), the decode (OR trees of the
reserved fields and 8-bit compares) between the registered RAM output and the FIFO, and the
CQ room flags (a 14-bit three-operand sum, registered). No loop searches a RAM.

CQ reservation
--------------

Each grant reserves one CQ record (``resv`` per queue, released by ``cw_cpl_done``). A queue
may be granted only while

  records in the CQ (cq_tail - cq_head) + records pending (resv) < CQ entries - 1

so a completion never waits for ring space and a full CQ blocks only its own queue. The room
is registered as two flags, room for one and room for two; in the cycle after a grant of the
queue the second applies, so back-to-back grants are exact. The completion writer moves its
``cq_tail`` no later than the matching ``cw_cpl_done`` pulse.

Validation and status
---------------------

Status priority: ABORTED (queue aborting at the grant), DESC_BUS (a beat had SLVERR or
DECERR; detail = RRESP), DESC_ECC (uncorrectable buffer error; detail = buffer slot, queue * 4 +
i), DESC_INVALID (detail below), else OK. The tag of a DESC_ECC completion comes from the
corrupted descriptor and may be wrong; the SQ index is exact.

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
     - CHAIN: reserved bytes 54-55 not zero, steps 0, counter width not 1..4; TREE: reserved
       byte 50 not zero, leaf count not 1..4096, scratch address at or above 2^48

The job-table entry carries the resolved output length (0 -> the digest size of the algorithm,
as the dispatcher resolves it).

HALT, restart, abort, disable
-----------------------------

- HALT: ``cw_err`` for a queue with the HALT policy, ``cw_halt`` (record write failed, any
  policy) and a direct error completion (DESC_INVALID, DESC_BUS, DESC_ECC) of a HALT queue set
  the queue's halted state; the direct case takes effect when the descriptor is decoded, before
  its record is written, so at most the two descriptors granted behind it follow. Jobs already
  granted when ``cw_err`` arrives (at most the four of the launch stage) still launch.
- Restart resumes with the next SQ entry (the head of the prefetch buffer; prefetched
  descriptors are kept across a halt). A restart during an abort is ignored. An error
  completion of a job launched before the halt (ABORTED included) that arrives after the
  restart applies the HALT policy again, so software restarts once no job is in flight.
- Abort: every descriptor from the SQ head up to the tail seen at the abort completes ABORTED
  (prefetched ones and those still in memory, fetched for their tag), ignoring halt and FENCE;
  descriptors granted before the abort still launch. ``eng_abort_*`` carries the queue's bit to
  the engine once the launch stage holds no job of the queue granted before the abort. When
  the last entry has completed the queue is halted.
- Clearing the queue's enable stops fetching and launching; once the queue's descriptor reads
  have returned, its ring state is reset (SQ head and fetch pointer 0, slots empty, HALT and
  abort cleared, the CQ head copy follows the register). Reservations and jobs in flight
  are kept until they complete.

Known limits
------------

- Latency on the doorbell-to-completion path: 2 cycles from the new tail to the AR and 5
  cycles from the descriptor's last R beat to ``job_o`` (measured in ``test_qm_prefetch``).
- WRR weights above ``PREFETCH_PER_QUEUE`` are honoured only while the descriptor refill keeps
  up within a turn (see Arbitration).
- Jobs of an aborted queue that are already in the job FIFO when the engine receives the abort
  are not covered by the abort message unless the dispatcher applies it to later arrivals.
- Two corrected words of one descriptor read count as one corrected event.

Verification
------------

``dv/unit/qm`` (cocotb, Verilator with assertions, ``make`` and ``make CONFIG=sb``; the harness
``tb_hce_qm`` packs the per-queue arrays) drives the queue manager with a Python
descriptor-read responder (random AR ready and latency, in-order beats per ID with interleaving
across IDs, SLVERR/DECERR on chosen descriptors), an engine and completion-writer model and a
scoreboard that checks every descriptor leaves once, in SQ order, unchanged, with the status
and detail of the specification's rules (``qm_model.py``). Tests: basic traffic, WRR shares,
prefetch bursts, depth and latency, CQ reservation, validation (directed per detail code and
random mutations), bus errors, ECC injection, HALT/CONTINUE and restart, abort, job ids and
``inflight_o``, reset under traffic, FENCE. Bound checkers (``hce_qm_bind.sv``):
handshakes on every port, the AXI4 manager checker on the descriptor read channel, one-hot
grants, launch FIFO, launch credits and job-id pool.
