Write DMA and completion writer
===============================

``hce_wdma`` (aclk) writes the engine's output words to the destination buffers and tells the
completion writer when a job's output is safely in memory; ``hce_cplw`` (aclk) writes the
16-byte completion records, moves the CQ tails and raises the events. Files:
``rtl/dma/hce_wdma.sv`` (job table, write slots, AW/W/B, job completion),
``hce_wdma_gather.sv`` (word-to-beat packing and burst closing), ``hce_cplw.sv``; payload types
in ``hce_dma_pkg.sv`` (``hce_wdma_burst_t``, ``hce_job_cpl_t``).

Parameters (checked at elaboration): AXI_DATA_W (64, 128), WR_OUTSTANDING (2..8),
DISPATCH_WINDOW (4..16, the job-table size), NUM_CORES (1..4, spill bursts; write DMA),
NUM_QUEUES (1..8, completion writer).

Write DMA
---------

Job table. Indexed by job id; written by the queue manager (``jt_wr_*``) when the job starts.
Per job: queue, SQ index, tag, interrupt flag, the start address (``dst_addr``), the next
destination byte (initialised to ``dst_addr``), the output byte count, the number of closed
bursts still waiting for BRESP, a write-error flag, a rewind flag, and the STATUS word once it
arrives. ``out_len`` is not used: the write DMA writes the bytes the engine sends.

Gather. The output words come straight from the output FIFO's head (its storage is the
register; the FIFO's read side is flops and a read multiplexer). A DATA word (nbytes
valid bytes from byte 0; the other bytes are cleared) is shifted to its destination byte lane
``dst mod BB`` and merged into a beat accumulator; a complete beat is written into the W FIFO
(16 beats) with its strobes. A write burst holds consecutive beats of one job inside one
16-beat-aligned block, so it has at most 16 beats and never crosses 4 KiB. It is closed:

* at the block end (the word that completes the block's last beat),
* at a word with ``burst_end`` (an arbiter burst of at most 16 words ends),
* at a STATUS word, or when a DATA word of another job arrives (defensive; the output arbiter
  always ends a job's burst with ``burst_end``).

Closing queues the burst (address, length, job) for AW and counts one more outstanding burst for
the job. A closing word that leaves bytes in a second beat takes one extra cycle to write that
beat; a word of another job while a burst is open waits one cycle. AW is thus issued only when
all of the burst's W beats are buffered, so W never waits for data that is behind another job's
words in the output FIFO.

AW, W, B. The head of the closed-burst FIFO is the AW request (no further register; the port
mux registers AW). It takes the lowest free write slot (AWID = {class 0, slot}); while the
request waits for the mux the slot is frozen, so the AW payload is stable (only an issue takes
a slot, so the frozen slot stays free). At most WR_OUTSTANDING bursts are issued and not yet
answered. W beats leave in burst order with WLAST from the burst length: the head beat belongs
to the oldest issued burst whose beats are not all sent (a FIFO of issued lengths) or, when
there is none, to the closed burst at the AW request; the mux takes W beats only from a client
whose AW it has granted, so a burst's first beat leaves together with its AW. ``b_ready_o`` is
always high; a BRESP frees its slot, decrements its job's count and, for SLVERR/DECERR, sets
the job's write-error flag.

Spill bursts. A TREE job's node-stack overflow reaches the write DMA as one arbiter burst of
a header word (DATA with ``spill`` and ``spill_hdr``: data[47:0] the 64-byte aligned scratch
address, data[49:48] the core) and ``SPILL_BURST_WORDS`` (8) DATA words with ``spill``, 8
bytes each, ``burst_end`` on the last. The header carries no bytes: the gather consumes it like
a STATUS word (closing any open burst) and the write DMA loads the spill pointer (address and
core) from it; each spill word is placed at the spill pointer instead of the job's destination
pointer and advances the spill pointer only, so spill bytes never move the job's destination
cursor and are not in out_bytes. An open burst is also closed when the spill flag changes, so a
closed burst is all spill or all data; a spill burst is 64 bytes at a 64-byte aligned address,
so it is one burst (4 beats at 128 bits, 8 at 64) that never crosses a 16-beat block or 4 KiB,
with every strobe set. Its AW carries AWID {IDC_SPILL, core} and takes no write slot; instead
it needs room in its core's spill FIFO (``SPILL_PER_CORE`` = 4 job ids, ``hce_dma_pkg``), which
its issue fills, so up to four spill bursts per core are in flight (the AXI checker's bound is
NUM_CORES x SPILL_PER_CORE for class 2). A spill burst that reaches the head of the closed-burst
FIFO while its core has no room does not hold the bursts behind it: once every issued burst has
sent its W beats (the W FIFO's head is then its first beat) and no park is filling, it leaves
the closed-burst FIFO and its beats move, one per cycle (4 at 128 bits, 8 at 64), into its
core's spill park (one park per core: the burst's AW fields and its beats); no AW issues from
the closed-burst FIFO during those cycles. A parked burst is the AW request as soon as its core
has room, before the closed-burst head (it is older, and a later spill burst of the same core
needs the same room); of several parked bursts whose cores have room the lowest core goes
first; none is offered while the head's own AW request waits for AWREADY (an offer is not
withdrawn). Its beats then leave from its park in AW order, all strobes set. A spill burst at
the head whose core's park is occupied is not offered before the parked burst (one AXI ID per
core keeps AW order); it waits at the head, with the bursts behind it, only while its own core
has no room, which takes ``SPILL_PER_CORE`` bursts of that core in flight and one parked: six
spill bursts of one core closed before the first of them has its BRESP. A waiting spill burst
of one core never holds another core's spill burst or a data burst while its own park is free.

Spill credit. That wait never arises in the engine: the output arbiter (dispatcher page,
Output arbiter) grants a core's spill header word only while fewer than ``SPILL_CREDITS`` = 5
(``hce_pkg``: ``SPILL_PER_CORE`` in flight and the park, checked at elaboration here) of that
core's spill bursts wait for their BRESP. The write DMA returns the credits as
``spill_ret_gray_o``: per core a ``SPILL_RET_W`` = 3-bit Gray code of its spill BRESPs taken,
from its own flop (one bit changes per BRESP), which ``hce_cdc`` synchronizes to eclk with two
flops per bit. The synchronized count lags and never leads the BRESPs, so at most five spill
bursts of a core are between the arbiter and their BRESP: four in flight and one that reaches
the closed-burst head finds its core's park free and parks. A spill burst at the head then
waits only for the W FIFO to reach its first beat or for another core's park to finish
filling (at most ``SPILL_BEATS`` cycles); no waiting spill holds the AWs behind it for a BRESP.
A spill burst counts in its job's outstanding bursts like a data burst, so the job's completion
waits for its BRESP, and a SLVERR/DECERR sets the job's write-error flag (the job ends WRITE_BUS). The port
mux routes a B of class IDC_SPILL to the write DMA's spill B port; as one AXI ID per core
returns its BRESPs in AW order, the head of the core's spill FIFO names the job. The BRESP,
OKAY or not, also increments the core's 8-bit ``spill_done_cnt_o`` (wrapping), which the read
DMA uses to hold spill reads (``spill_seq_ok``). The mux routes one B per cycle from one hold
register, so the data and the spill B port are never valid together (a bound checker asserts
it); both are always ready. A rewind (below) does not touch the spill pointer or the count: a
retried TREE job sends a new header before each spill burst it rewrites. The count moves only
for a burst that was written, so it stays equal to the tree sequencer's spill numbering only
because a started spill burst always reaches the write DMA whole, after a kill too (the
contract's rule for the cluster's output mux); a burst cut short by its job's STATUS word
would be written with the bytes it has and counted, but a header alone, or a burst dropped
whole, writes nothing and is never counted, and a later spill read of that core numbered past
it would wait for ever.

Retry (``ST_RETRY``). A STATUS word with status ``ST_RETRY`` (the job's lane saw one
state-bank parity group and the job runs again from its start) rewinds the job's output instead
of ending the job: it closes the job's open burst like any STATUS word, sets the job's next
destination byte back to its start address and its byte count to zero, and sets the rewind
flag; the job's STATUS and completion state are not touched (no completion is sent, the
job-table entry stays, the job id stays in use) and its write-error flag is kept, so a BRESP
error of the first attempt still ends the job WRITE_BUS. While the rewind flag is set and any
burst of the job (closed, issued or waiting for BRESP) is still counted, the retry's DATA words
must not be written; the flag clears in the cycle the count is zero, and in that cycle the
job's bit of ``rew_done_tgl_o`` (one flop per job id) toggles: exactly one toggle per
``ST_RETRY``. The crossing carries the toggles to the engine bit by bit (``hce_cdc``, two-flop
synchronizers), and the output arbiter (``hce_out_arb``) grants no DATA word of a job from its
``ST_RETRY`` word until that job's toggle has changed; the retry's words wait in their cluster
and every other job's words pass to the output FIFO. As a safeguard the write DMA also does not
take a DATA word of a job whose rewind flag is set while a burst of it is counted (it waits at
the output FIFO's head); with the arbiter's hold that case does not occur. The retry's first
DATA word is therefore taken only after every BRESP of the first attempt has returned, and no
write of the first attempt can land after a write of the retry at the same address. The hold
adds the crossing's delay (about 3 eclk) after the last first-attempt BRESP to a retry whose
first word is ready by then; ``test_retry_pass`` measures it. Any number of ``ST_RETRY`` words
may come for a job; each rewinds it. A STATUS word
with any other status ends the job as below (the rewind flag is irrelevant then).

Job completion. A job whose STATUS word has arrived and whose count is zero, or is one with
that burst's BRESP arriving in this cycle, is ready; one ready job per cycle (round robin) goes
through the completion register to the completion writer with its queue, SQ index, tag,
interrupt flag, byte count, detail and status (WRITE_BUS if any data BRESP failed, replacing
the engine's status). The STATUS word itself never stalls the word stream.

Latency: a word that completes a beat is in the W FIFO one cycle after the output FIFO hands it
over; burst closed to AWVALID at the mux client one cycle, its first W beat with it; last data
BRESP (taken in cycle 0, straight from the port) to the job completion valid in cycle 1 (a
STATUS word after the last BRESP: cycle 2).

Completion writer
-----------------

Sources: job completions from the write DMA and direct completions from the queue manager
(DESC_INVALID, DESC_BUS, DESC_ECC, ABORTED before launch), round robin; the priority moves past
a source when its completion is first offered as the AW request, so a request that has to wait
for the port mux does not keep the turn.
In ``hce_bus_dma`` the direct completions pass a register slice (``hce_skid_buf``
``u_dcpl_reg``) before the writer: the writer's ready follows the port mux's AW arbitration of
the request it builds from the completion, and without the slice that path ran from the queue
manager's launch FIFO back to its queue counters in one cycle. The slice costs one cycle on a
direct completion and keeps one per cycle.

Records in flight. Each queue has an issue pointer (the CQ entry of its next record, with the
phase of that pass) ahead of its CQ tail. A record takes the entry at the issue pointer when its
AW is taken, and the pointer moves on by one in the same cycle, so records of one queue take
their entries in the order their completions are chosen. Up to ``CPL_PER_QUEUE`` (4) records of
one queue and ``CPL_OUTSTANDING`` (8) records in all (``hce_dma_pkg``) may wait for their
BRESP; a completion waits only while its queue is at its limit or all 8 are in flight. AWID is
``{IDC_DESC, queue}`` as before: the records of one queue share one ID, so the interconnect
returns their BRESPs in issue order (AXI4 ordering for one ID), while records of different
queues, and records and data writes, complete in any order. The CQ tail of a queue therefore
moves by one, in order, on each record's OKAY BRESP, and after that BRESP the entries up to the
tail are all in memory. Each record in flight keeps its completion fields in one entry of an
8-entry record table (lowest free entry), and each queue keeps the table indexes of its records
in flight in a 4-entry FIFO in issue order, from which its next BRESP takes its record. The
record address of a queue is a register that advances by 16 bytes (back to ``cq_base`` at the
ring end) when a record of the queue is taken, so the records of one queue can be taken in
consecutive cycles. Nothing else holds a completion back: in particular not the queue's enable,
since a waiting completion would stop every other queue's completions behind it (the write
DMA's completion register, the queue manager's launch FIFO). The queue manager's CQ
reservation (one entry per descriptor handed on, released at the record's BRESP) keeps the
issue pointer from passing the CQ head.

Record: ``hce_cpl_t`` (tag, SQ index, status, phase, out_bytes, detail; reserved bytes zero;
out_bytes 0 for direct completions) at ``cq_base + entry * 16``, one beat at 128 bits, two at
64 bits (bytes 0-7, then 8-15), all strobes set. The phase bit is 1 on the first pass around
the ring and flips whenever the issue pointer wraps (ring size ``2^cq_log2``).

Disabled queues. A disabled queue keeps its tail, issue pointer and phase, so the records of
its jobs and direct completions in flight are written at its issue pointer as usual (register
map, queue rules), and CQ_TAIL shows where the last one went once its BRESP is in. When the
queue is enabled again, the tail and issue pointer return to 0 and the phase to 1 once the
queue has no record in flight and no record request of it is waiting for the port mux (an
offered AW is not withdrawn); the queue takes no completion in that cycle, so its next record
goes to entry 0 of the (possibly moved) ring. Software enables the queue again only once
STATUS shows no job in flight; a completion that arrives later still lands at the issue pointer
then current.

On the record's BRESP (one cycle later, as single-cycle pulses):

=================  ==========================================================================
BRESP              Effect
=================  ==========================================================================
OKAY / EXOKAY      cq_tail advances (wrap); ``cq_irq_o[q]`` if the job asked for an
                   interrupt, and always for a direct completion (its descriptor's flag may
                   be unreadable); ``cw_cpl_done``; ``cw_job_free`` for a job; for a non-OK
                   status ``cw_err`` and an error record of the status (table below)
SLVERR / DECERR    the queue's CQ closes (below): cq_tail unchanged; ``cw_halt``;
                   ``cw_cpl_done``; ``cw_job_free`` for a job; for a non-OK status the error
                   record of the status, then a record-write error record
=================  ==========================================================================

Record-write errors. A failed record write closes the queue's CQ until a QCMD restart reopens
it, or until the queue is re-initialized (disabled and enabled again, see Disabled queues): from
the failing BRESP on, no record of the queue is written and its CQ tail does not move. The
records of the queue that were already issued behind the failing one (up to 3, same ID, so their
BRESPs come after it) are handled as failed whatever their BRESP. A record AW of the queue
already offered at the failing BRESP is not withdrawn: it is written and handled as failed, as
the records issued before it. Every later completion of
the queue is taken without a write (one per cycle, in a cycle without a BRESP); each of them has
the effects of the SLVERR row (``cw_halt``, ``cw_cpl_done``, ``cw_job_free``, its error record
when its status is not OK, and a record-write error record). Entries past CQ_TAIL may then hold
records of the current pass that were issued before the failure returned; software, which stops
at the first entry with the old phase (the failed one's), never takes them.

Reopen at a restart. A QCMD restart (``restart_i``, the same pulse that ends the queue
manager's HALT) of a queue whose CQ is closed when the restart is written reopens the CQ once
the queue has no record in flight and no record request of it is waiting for the port mux (the
records in flight are still handled as failed): the issue pointer returns to CQ_TAIL, the entry
of the failed record, with the phase of that entry's pass (the tail's phase: 1 on the first pass,
flipping each time the tail wraps), and the record address to ``cq_base + 16 x CQ_TAIL``; the
queue takes no completion in that cycle. CQ_TAIL is unchanged by the reopen; the next record of
the queue is written at CQ_TAIL with that phase, and the records after it follow as usual. A
restart written while the CQ is open does nothing here (a failure whose BRESP is still on its
way closes the CQ afterwards and halts the queue again, so software restarts again). A ring
restart (an enable) that is pending wins over the reopen. The completions released while the CQ
was closed are not written again: each has its record-write error record. Software recovery
(programming guide): take the records up to CQ_TAIL, write the entries CQ_TAIL to CQ_TAIL + 3
(modulo the ring size) with the phase bit opposite to the one it expects there next, since the
failed record's entry and up to three records issued behind it may hold bytes of the current
pass, set CQ_HEAD to CQ_TAIL, then write QCMD restart. Disabling and enabling the queue (as at
bring-up) also reopens the CQ, at entry 0 with phase 1.

Error-log records (``hce_err_rec_t``, layout unchanged): status, queue, SQ index, tag, RAM id
and address. For the status of a completion:

=================================================  ================  =====================
Status                                             RAM id            Address
=================================================  ================  =====================
DATA_ECC                                           RAM_RD_BUF        detail
DESC_ECC                                           RAM_DESC_BUF      detail (buffer slot)
CTX_ECC                                            RAM_CTX           detail (context slot)
KEY_ECC                                            RAM_KEY           detail
STACK_ECC                                          RAM_NODE_STACK    detail
STATE_PARITY                                       RAM_STATE_BANK    detail[12:8] (lane)
STATE_PARITY with detail bit 14 (midstate)         RAM_MIDSTATE      detail[12:8] (word)
every other non-OK status (DESC_INVALID,           RAM_NONE          detail
DESC_BUS, DATA_BUS, WRITE_BUS, CTX_INVALID,
KEY_EMPTY, KEY_POLICY, KEY_ZEROIZED, ABORTED,
UNSUPPORTED)
=================================================  ================  =====================

A record-write error record has status WRITE_BUS, RAM_NONE and address 0xFFFF (the record-write
marker), with the queue, SQ index and tag of the completion whose record was lost. A completion
that failed itself and whose record write failed gives two records: its own, then the
record-write error record (a data WRITE_BUS job whose record write also failed gives a WRITE_BUS
record with its detail and then the one with 0xFFFF). ``b_ready_o`` is low while an error
record is due and the error-record register is full, and in the cycle in which the second
record of such a pair is written into it; the port mux then keeps the response in its B hold
register (BREADY low) until it is taken, so BREADY never depends on BID or BRESP in the same
cycle.

Pipeline: the completion chosen by the source arbiter is the AW request itself (the port mux
registers AW); its record address is the queue's address register. While the request waits for
the mux its source stays chosen. The record's first W beat is offered with its AW while no older
record waits for its beats, and the mux takes it together with the AW; a record whose AW is taken
enters a two-entry W FIFO unless its only beat left in that cycle. A job completion offered in
cycle 0 thus has its AW and first W beat at the port in cycle 1, and a queue's next record can
follow in the next cycle.

Rate: with a record round trip of R aclk cycles (AW to BRESP, 100-cycle memory: about 105), one
queue completes up to 4 records per R cycles (one record per R cycles with one record in flight
before), and all queues together up to 8 per R cycles, as long as the sources offer them.

Verification
------------

``dv/unit/wdma`` drives the write DMA, the completion writer and the AXI port mux together
(cocotb, Verilator with assertions, every register from a random initial value, both shipped
configurations, fixed seeds). A Python AXI
write subordinate on the mux's manager port applies strobes to a byte memory (data bytes land at
their BRESP, record bytes at their last W beat), with random AWREADY/WREADY, BRESP after a
random latency, out of order across IDs and in order per ID, and SLVERR/DECERR on chosen data
bursts or records; it asserts the record bounds (4 per AWID, 8 in all). The engine model starts
jobs through the job table, sends each job's words in arbiter bursts (random nbytes, partial
words in mid-stream, random burst_end, interleaved across jobs) and its STATUS word (for a
retried job first a prefix of other bytes and ST_RETRY), reuses job ids after
``cw_job_free``, and sends direct completions. Checks, from the specification: every byte at its
destination and no strobe outside a destination or a CQ ring; no data burst of a job without
BRESP when its record is written; record fields, entry (the queue's issue pointer) and phase;
cq_tail after each record BRESP; cq_irq, cw_job_free, cw_cpl_done, cw_err, cw_halt and error
records (RAM id and address of the status table) in BRESP order and never before the BRESP;
for a closed queue, one cw_cpl_done, cw_halt and record-write error record per later completion
and no cq_irq or cw_err; the retry's first DATA word taken only with every first-attempt write
answered; spill bursts (from jobs that send them between their data bursts, on random cores):
one AW at the header's address with AWID {IDC_SPILL, core}, 64 bytes, every strobe, the
burst's bytes, at most SPILL_PER_CORE (4) per core in flight, the job's record only after the
spill BRESPs, WRITE_BUS after a failed one, spill bytes never at the destination or in
out_bytes, and
``spill_done_cnt_o`` per core never ahead of the spill BRESPs given and equal to them at the
end; the AXI4 manager checker bound on the mux.

=========================  ======================================================================
Test                       Checks
=========================  ======================================================================
test_wdma_random           150 (main) / 60 (small) jobs, 25 % placed across 4 KiB, zero-length
                           jobs, direct completions, rings of 4 and 8 entries wrapping
test_wdma_write_err        SLVERR/DECERR on 10 % of data bursts: WRITE_BUS, cw_err, error record;
                           engine statuses DATA_BUS, DATA_ECC, CTX_ECC, STATE_PARITY, KEY_ECC,
                           STACK_ECC, KEY_EMPTY, ABORTED kept and logged with their RAM ids
test_wdma_rec_err (2)      4 % of record writes fail: halt, the job's error record and the
                           record-write error record, tail kept, CQ closed: every later
                           completion of the queue released and logged without a write
                           (2): then a QCMD restart of every closed queue and more jobs:
                           records from cq_tail on with the tail's phase, cq_tail follows
test_wdma_outstanding      BRESP latency 150-200 cycles: WR_OUTSTANDING data bursts in flight (8 in
                           the main configuration, 2 in the small one were measured)
test_axi_mux_read          the mux's read side: the three read clients issue bursts of their ID
                           classes within their outstanding bounds; R out of order across IDs,
                           interleaved, clients stalling R: every client gets exactly its class's
                           beats in port order
test_wdma_queue_disable    two rounds, each disabling one queue while a job of it runs and (where
                           possible) a record of it waits for BRESP, with a direct completion of it
                           behind the disable: its records land at its kept issue pointer, other
                           queues keep completing, cq_tail is kept while it is idle and disabled;
                           then its CQ is moved and it is enabled again: records restart at entry
                           0, phase 1, and wrap the new ring
test_wdma_retry            half of the jobs retried (ST_RETRY after a prefix of other bytes), BRESP
                           latency 2-80 cycles, 5 % failed data bursts: destination bytes are the
                           retry's, out_bytes the retry's count, a first-attempt error kept
test_axi_guard (3 tests)   the port guard with the units' reset following its acknowledge (as in
                           hce_reset): an engine reset request at a random point of traffic with
                           AW and W stalled; no new AW after the stop but the one in the skid
                           entry, the acknowledge only with no W beat owed, no AW after it, every
                           owed BRESP taken, the acknowledge falls after the request
test_wdma_cpl_rate         zero-length jobs of one queue, 100-cycle BRESP latency: 4 records of
                           the queue in flight, 37.4 (main) / 30.0 (small) records per 1,000
                           cycles, including the start and end of the run (one record in flight
                           allows at most 10)
test_wdma_spill (4 tests)  60 % of the jobs send one to four spill bursts between their data
                           bursts (100 jobs main, 40 small, cores 0-3, some scratch entries at
                           the end of a 4 KiB page), AW/W backpressure, BRESP latency 2-60;
                           first all OKAY, then SLVERR/DECERR on 15 % of the spill and 5 % of the
                           data bursts (the jobs with a failed write end WRITE_BUS); third
                           (``test_wdma_spill_park``): up to ten spill bursts per job, BRESP
                           latency 150-220: a core's room runs out, more than two spill bursts of
                           a core in flight (4 seen), and data AWs issued while a spill burst
                           waits in a park (43 in the main configuration, 3 in the small);
                           fourth (``test_wdma_spill_two_cores``): only cores 0 and 1 spill,
                           every eighth job ten spill bursts back to back (cores 0 and 1 in
                           turn), beside data-only jobs of up to 2 KiB, BRESP latency 300-400:
                           both cores' parks occupied at once (2,674 / 1,365 cycles), data
                           bursts at the closed-burst head and data AWs issued meanwhile, the
                           words sent with the output arbiter's spill credit (a core's spill
                           burst only while fewer than five of its bursts wait for their BRESP
                           by ``spill_ret_gray_o``): a spill burst that neither issues nor parks
                           at the head waits only for the W FIFO or a filling park, never
                           behind its own core's parked burst (0 cycles; 597 in the main
                           configuration before the credit), and the credit holds bursts back;
                           ``spill_ret_gray_o`` is the Gray code of the spill BRESP count in
                           every cycle (every test)
=========================  ======================================================================

All sixteen tests pass in both configurations (``make -C dv/unit/wdma CONFIG=main`` and
``CONFIG=small``). ``test_wdma_spill`` fails on each of these one-line faults (mutation runs on
a copy of the source, not kept): spill words advancing the job's destination pointer, a spill
BRESP error not reaching the job's status, ``spill_done_cnt`` counting only OKAY responses, and
a spill AW issued without room in its core's spill FIFO.
