Write DMA and completion writer
===============================

``hce_wdma`` (aclk) writes the engine's output words to the destination buffers and tells the
completion writer when a job's output is safely in memory; ``hce_cplw`` (aclk) writes the
16-byte completion records, moves the CQ tails and raises the events. Files:
``rtl/dma/hce_wdma.sv`` (job table, write slots, AW/W/B, job completion),
``hce_wdma_gather.sv`` (word-to-beat packing and burst closing), ``hce_cplw.sv``; payload types
in ``hce_dma_pkg.sv`` (``hce_wdma_burst_t``, ``hce_job_cpl_t``).

Parameters (checked at elaboration): AXI_DATA_W (64, 128), WR_OUTSTANDING (2..8),
DISPATCH_WINDOW (4..16, the job-table size), NUM_QUEUES (1..8, completion writer).

Write DMA
---------

Job table. Indexed by job id; written by the queue manager (``jt_wr_*``) when the job starts.
Per job: queue, SQ index, tag, interrupt flag, the next destination byte (initialised to
``dst_addr``), the output byte count, the number of closed bursts still waiting for BRESP, a
write-error flag, and the STATUS word once it arrives. ``out_len`` is not used: the write DMA
writes the bytes the engine sends.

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
for the port mux does not keep the turn. A completion waits while its queue has a record in
flight: one record per queue is written at a time (its slot is the CQ tail, which moves only on
the record's BRESP); records of different queues overlap. Nothing else holds a completion back:
in particular not the queue's enable, since a waiting completion would stop every other
queue's completions behind it (the write DMA's completion register, the queue manager's launch
FIFO).

Record: ``hce_cpl_t`` (tag, SQ index, status, phase, out_bytes, detail; reserved bytes zero;
out_bytes 0 for direct completions) at ``cq_base + cq_tail * 16``, AWID = {class 1, queue}, one
beat at 128 bits, two at 64 bits (bytes 0-7, then 8-15), all strobes set. The phase bit is 1 on
the first pass around the ring and flips whenever the tail wraps (ring size ``2^cq_log2``).

Disabled queues. A disabled queue keeps its tail and phase, so the records of its jobs and
direct completions in flight are written at its CQ tail as usual (register map, queue rules),
and CQ_TAIL shows where the last one went. When the queue is enabled again, the tail returns to
0 and the phase to 1 once the queue has no record in flight and no record request of it is
waiting for the port mux (an offered AW is not withdrawn); the queue takes no completion in
that cycle and in the following address refresh, so its next record goes to entry 0 of the
(possibly moved) ring. Software enables the queue again only once STATUS shows no job in
flight; a completion that arrives later still lands at the tail then current.

On the record's BRESP (one cycle later, as single-cycle pulses):

=================  ==========================================================================
BRESP              Effect
=================  ==========================================================================
OKAY / EXOKAY      cq_tail advances (wrap, phase flip); ``cq_irq_o[q]`` if the job asked for
                   an interrupt, and always for a direct completion (its descriptor's flag may
                   be unreadable);
                   ``cw_cpl_done``; ``cw_job_free`` for a job; for a non-OK status ``cw_err``
                   and an error record (status, queue, SQ index, tag, RAM from the status:
                   DATA_ECC read buffer, DESC_ECC descriptor buffer, CTX_ECC context store,
                   KEY_ECC key store, STACK_ECC node stack, STATE_PARITY state bank; address =
                   detail)
SLVERR / DECERR    cq_tail unchanged; ``cw_halt``; ``cw_cpl_done``; ``cw_job_free`` for a job;
                   an error record with status WRITE_BUS and address 0xFFFF (the record-write
                   marker)
=================  ==========================================================================

``b_ready_o`` is low only while an error record is due and the error-record register is full;
the port mux then keeps the response in its B hold register (BREADY low) until it is taken, so
BREADY never depends on BID or BRESP in the same cycle.

Pipeline: the completion chosen by the source arbiter is the AW request itself (the port mux
registers AW); its record address ``cq_base + tail * 16`` is kept per queue in a register (a
48-bit pointer add from flops, recomputed while the queue has no record in flight; in the cycle
after the tail moves the queue waits for the new address). While the request waits for the mux
its source stays chosen. The record's first W beat is offered with its AW while no older record
waits for its beats, and the mux takes it together with the AW; a record whose AW is taken
enters a two-entry W FIFO unless its only beat left in that cycle. A job completion offered in
cycle 0 thus has its AW and first W beat at the port in cycle 1.

Not in this release: more than one record in flight per queue. The record address of a second
record would need an issue pointer ahead of the CQ tail (BRESPs of one AWID return in order, so
the tail can still move per BRESP); a failed record write with later records of the same queue
already in flight then needs a defined recovery (rewind of the issue pointer on restart). The
unit test's model places every record at the CQ tail of its BRESP time, so it checks the
one-record rule as part of the record address.

Verification
------------

``dv/unit/wdma`` drives the write DMA, the completion writer and the AXI port mux together
(cocotb, Verilator with assertions, every register from a random initial value, both shipped
configurations, fixed seeds). A Python AXI
write subordinate on the mux's manager port applies strobes to a byte memory, with random
AWREADY/WREADY, BRESP after a random latency, out of order across IDs, and SLVERR/DECERR on
chosen data bursts or records. The engine model starts jobs through the job table, sends each
job's words in arbiter bursts (random nbytes, partial words in mid-stream, random burst_end,
interleaved across jobs) and its STATUS word, reuses job ids after ``cw_job_free``, and sends
direct completions. Checks, from the specification: every byte at its destination and no strobe
outside a destination or a CQ ring; no data burst of a job without BRESP when its record is
written; record fields, slot and phase; cq_tail after each record BRESP; cq_irq, cw_job_free,
cw_cpl_done, cw_err, cw_halt and error records in BRESP order and never before the BRESP; the
AXI4 manager checker bound on the mux.

=========================  ======================================================================
Test                       Checks
=========================  ======================================================================
test_wdma_random           150 (main) / 60 (small) jobs, 25 % placed across 4 KiB, zero-length
                           jobs, direct completions, rings of 4 and 8 entries wrapping
test_wdma_write_err        SLVERR/DECERR on 10 % of data bursts: WRITE_BUS, cw_err, error record;
                           engine statuses DATA_BUS, DATA_ECC, CTX_ECC kept and logged
test_wdma_rec_err          20 % of record writes fail: halt, record-write error record, tail kept
test_wdma_outstanding      BRESP latency 150-200 cycles: WR_OUTSTANDING data bursts in flight (8 in
                           the main configuration, 2 in the small one were measured)
test_axi_mux_read          the mux's read side: the three read clients issue bursts of their ID
                           classes within their outstanding bounds; R out of order across IDs,
                           interleaved, clients stalling R: every client gets exactly its class's
                           beats in port order
test_wdma_queue_disable    two rounds, each disabling one queue while a job of it runs and (where
                           possible) a record of it waits for BRESP, with a direct completion of it
                           behind the disable: its records land at its kept CQ tail, other queues
                           keep completing, cq_tail is kept while it is idle and disabled; then its
                           CQ is moved and it is enabled again: records restart at entry 0, phase 1,
                           and wrap the new ring
=========================  ======================================================================

All six tests pass in both configurations.
