Read DMA
========

``hce_rdma`` (aclk) turns read commands of the core clusters into AXI4 read bursts, receives
the data in any order into a SECDED reorder buffer, and hands each stream its bytes in command
order, packed from byte 0 of every beat. Files: ``rtl/dma/hce_rdma.sv`` (top, slot accounting,
R path, buffer), ``hce_rdma_split.sv`` (per-stream command FIFO and burst splitter),
``hce_rdma_rel.sv`` (release and realignment), ``hce_rdma_out.sv`` (per-stream output buffer
and credits), payload types in ``hce_dma_pkg.sv``.

Parameters
----------

==================  ==========================================================================
Parameter           Meaning (checked at elaboration)
==================  ==========================================================================
AXI_DATA_W          64 or 128; beat size BB = AXI_DATA_W / 8 bytes
RD_OUTSTANDING      bursts issued and not yet complete (RLAST received), power of 2, 2..16
RD_BUF_BYTES        reorder buffer, power of 2, 512..4096, at least RD_OUTSTANDING * 16 * BB
NUM_CORES           1..4; NUM_STREAMS = 2 * NUM_CORES, stream = {core, lane}
==================  ==========================================================================

Derived: ``NUM_SLOTS = min(16, RD_BUF_BYTES / (16 * BB))`` slots of 16 beats (the slot is the
ARID index, 4 bits); ``SHARE = max(1, NUM_SLOTS / NUM_STREAMS)``; ``STREAM_CAP =
max(SHARE, NUM_SLOTS / 2)``. Datacenter-RoT: 16 slots, SHARE 2, STREAM_CAP 8. Secure-boot:
4 slots (2 may be outstanding), SHARE 2, STREAM_CAP 2. A buffer larger than 16 slots is not
used beyond 16 slots. Fixed: command FIFO depth 5 per stream, output buffer depth 4 per stream.

Data path
---------

::

   cmd --> [skid] --> end = addr+len-1 --> stream FIFOs (5) --> splitters --> RR issue --> AR
                       (bypassed when empty) ----------------^        | slot, burst entry
   R --> [reg] --> buffer write {slot, beat}            per-stream slot-order FIFOs
                     |                                             |
                 SECDED RAM (NUM_SLOTS*16 x (AXI_DATA_W+1))  <-- RR release select
                     | 2 cycles (RAM, registered decode)
                   barrel shift {raw, carry[stream]} >> off --> stream output buffer (4) --> out

Commands and bursts
-------------------

* The command register computes the last byte address ``addr + len - 1`` (a 48-bit pointer add
  from flops) and routes the command to its stream's FIFO. Commands of length 0 and commands of
  a stream beyond NUM_STREAMS are dropped (the cluster never sends them).
* The splitter cuts a command into bursts that end at a 16-beat-aligned block boundary (256
  bytes at 128 bits, 128 bytes at 64 bits) or at the command end. A burst therefore never has
  more than 16 beats and never crosses 4 KiB; all bursts of a long command except the first and
  the last are full. ARADDR is the burst's first byte rounded down to the beat.
* A command for a stream whose FIFO is empty and whose splitter can load goes straight into the
  splitter (the FIFO is bypassed), so its first burst is offered in the next cycle.
* Issue: round robin among streams that have a burst and may take a slot, when a slot is free
  and fewer than RD_OUTSTANDING bursts are outstanding. The AR request goes to the port mux
  without a register (the mux registers AR at the port); while it waits for the mux, its stream
  and slot are frozen, so the request stays stable (the stream's request cannot fall while
  nothing issues, and only an issue takes a slot). The round-robin priority moves past the
  stream when its request is first offered, not when the mux takes it, so AR back-pressure does
  not keep the turn with the stream that happened to wait. A stream with
  fewer than SHARE slots may take any free slot; a stream with more may take one only while more
  than SHARE slots are free; no stream holds more than STREAM_CAP. The slot is the lowest free
  one (priority encoder on flops). Each issued burst enters its stream's slot-order FIFO with its
  length and the command's realignment data.

No stream blocks another inside the read DMA: a stream whose output is stalled keeps at most
STREAM_CAP slots (leaving at least SHARE free while others ask) and releases nothing, while
other streams keep issuing and releasing. The one shared resource is the command input, which
takes commands in arrival order: a command for a stream whose command FIFO is full waits and
holds the commands behind it. The FIFO holds 5 commands beyond the active one, which covers the
commands a cluster lane issues per job, also with a spill read held at its head: the tree
sequencer keeps at most one fill and four leaf reads (its LEAF_AHEAD) outstanding, and may issue
all four leaves after the fill, so a held spill read never fills its stream's FIFO and the
shared input never waits for a spill write.

Spill reads
-----------

A command with ``spill`` (a TREE job's node-stack fill from its scratch buffer) carries
``spill_seq``, the number of spill bursts its core had issued up to and including the burst
that wrote the entry (wrapping at 256). The write DMA counts the spill BRESPs it has taken per
core (``spill_done_cnt_i[core]``, 8 bits, wrapping). The splitter does not load a spill read
until ``spill_seq_ok(spill_done_cnt_i[core], spill_seq)`` ((done - seq) mod 256 below 128), so
the read never overtakes the write of the same bytes. The rule: the command waits at the head
of its stream's command FIFO; the stream's later commands wait behind it (a stream's commands
are served in order, as its data must return in order); other streams' FIFOs and splitters go
on, and the shared command input waits for it only when that stream's FIFO is full, as for any
command. The count only moves forward, so a head once released stays released until it is
loaded. A released spill read is an ordinary command: class 0 IDs, a reorder-buffer slot,
realignment, and poison on SLVERR/DECERR (the job ends DATA_BUS) or an uncorrectable buffer
error (DATA_ECC). The check is an 8-bit subtraction from flops (the count is a register of the
write DMA) into the splitter's load enable.

R path and reorder buffer
-------------------------

``r_ready_o`` is always high: every burst owns its slot. The R beat comes from the port without
a register in the mux; it is registered here, then written
at ``{slot, beat count of the slot}`` with the bus-error bit (RRESP[1]) stored beside the data,
so the SECDED word is AXI_DATA_W + 1 bits. Beats of different IDs may interleave; each slot has
its own beat counter. RLAST marks the slot complete and ends its outstanding count. A single-bit
error is corrected on read and reported on ``evt_o.corr``; a double-bit error sets
``evt_o.uncorr`` and poisons the beat. Injection (``inj_i``) applies to the next written beat.
Scrubbing: an ``hce_scrub_ctl`` (``scrub_i`` from the CSR block's SCRUB_CTRL) reads the buffer in
cycles without a release read (and not the word an R beat writes in that cycle) and writes a
corrected word back in a cycle with neither an R beat write nor a release read, unless that
word was written in between; the release stage takes RAM data only for its own reads, so scrubbing
never delays
traffic. An uncorrectable word is reported on ``scrub_uncorr_o`` / ``scrub_uncorr_addr_o`` (a
no-job error-log record) by the scrub controller's report rule (:doc:`common`, Background scrub controller): the find is
held while a job may still read the word, dropped when a job reads it (that job's record is the
one), reported when a user write replaces the word or a scrub read finds it no longer live (a burst's R beat); a release read of a word is the user read (a word
stays live once written, so the controller's job-seen word keeps a word that a release read
found uncorrectable from a later report); a flag per word records words written since reset, and scrub-read
events of never-written words are dropped (the RAM has no reset). A write-back never takes an
injected flip. ``syn/synth_unit.sh hce_rdma rtl/dma/dma.f aclk`` with the scrubber
(Datacenter-RoT, ASAP7 RVT slow corner, 2000 ps, before placement, the buffer as flops of the
behavioral RAM model): 251,991 cells, worst setup slack 369 ps, in the release stage's slot
FIFOs, not on a scrub path; run once, no make target, with the 4-deep stream command FIFOs
(not rerun since they hold 5: about 840 more flops at Datacenter-RoT).

Release and realignment
-----------------------

A stream's head slot is released beat by beat as its beats arrive, without waiting for RLAST:
beats of one burst (one ID) arrive in order, so raw beat b of the head slot is in the buffer
once the slot is complete or more than b of its beats have been written (the slot's write beat
counter; a write is visible to a read in the next cycle). Stage 0 picks one stream per cycle
(round robin among streams whose next raw beat is written and whose output buffer has a credit)
and reads the raw beat; stage 1 is the RAM; stage 2 has the registered, corrected data. With
``off = addr mod BB``, output beat i of a command is bytes off..BB-1 of raw beat i followed by
bytes 0..off-1 of raw beat i+1. The stream's previous raw beat is kept in a carry register, so
raw beat j produces output beat j-1 (off > 0) or beat j (off = 0). A command with off > 0 whose
last raw beat holds more than off bytes needs one output beat after its last raw beat: the flush
beat, which uses a pipeline cycle without a RAM read. ``nbytes`` is BB on every beat but the
command's last, which has ``((len - 1) mod BB) + 1``; ``last`` is set on that beat. Bytes at and
above ``nbytes`` are undefined. The shifter writes straight into the stream's output buffer,
which is its register; with the buffer empty the beat is also offered to the read-data FIFO in
that cycle (bypass) and stored only if not taken. Credits (4 per stream) cover the 4-cycle round
trip from selection to the credit returning, so one stream alone can also release one beat per
cycle.

Poison: an output beat is poisoned when it holds bytes of a raw beat that carried a bus error or
an uncorrectable ECC error, and every later beat of the command is poisoned too (sticky per
stream until the command's last beat). ``bus_err`` tells which error came first: 1 for
SLVERR/DECERR, 0 for ECC (a beat with both counts as ECC, its stored error bit being
unreliable). The slot is freed when its last beat is read; the next write into it comes at
least two cycles later, after a new AR.

Latency and throughput
----------------------

Command accepted in cycle 0 to the AR request at the mux in cycle 2 (command register, then the
splitter loaded through its FIFO bypass; the mux adds its port register). An R beat of a
stream's head slot taken at the port in cycle 0 gives its output beat valid in cycle 4 (R
register and buffer write, selection, RAM, decode and shift; an empty output buffer passes the
beat on in the cycle it is written and stores it only if the read-data FIFO does not take it); a
burst's first output beat thus follows its first R beat, not its RLAST. One R beat and one
output beat per cycle in total.

Timing: every stage starts from flops, except the AR request, which the mux registers. The
longest aclk paths are the release selection (slot complete and slot write-count lookups, a
4-bit compare, round-robin grant, selected-head mux, RAM address), the issue path (stream
requests, round-robin grant, burst mux, the mux's client arbiter into its AR register) and the
stage-2 path (carry-register mux by stream, 16-position byte shifter into the output buffers);
each is a few multiplexer levels. The only adders are pointer adds (last byte address, 40-bit
block increment, 4-bit beat counts). No timing run was made on this unit yet.

Verification
------------

``dv/unit/rdma`` (cocotb, Verilator with assertions, every register from a random initial value,
both shipped configurations, fixed seeds):
a Python AXI subordinate that answers bursts out of order across IDs with random latency,
interleaved beats of different IDs, RVALID gaps and SLVERR/DECERR on chosen beats; random
commands on all streams (byte-unaligned addresses and lengths, 1-byte commands, commands across
4 KiB); random per-stream output backpressure. The scoreboard computes every output beat (data,
nbytes, last, poison, bus_err) from the memory model and the command list. The AXI4 manager
checker is bound on AR/R; the common-cell checkers (FIFO, credit, arbiter, handshake) are bound
inside.

======================  ========================================================================
Test                    Checks
======================  ========================================================================
test_rdma_random        260 (main) / 120 (small) commands plus 6 placed across 4 KiB: data,
                        nbytes, last, per-stream order, AR rules, outstanding bound
test_rdma_bus_err       SLVERR/DECERR on 12 % of bursts (one beat or all): poison from the failing
                        beat on, bus_err 1, other commands intact
test_rdma_ecc           single-bit injections corrected (one corr event each), double-bit
                        injections poison with bus_err 0 (one uncorr event each)
test_rdma_hol           one stream's output stalled while it holds four 4 KiB commands: all other
                        streams' commands complete, then the stalled stream drains correctly
test_rdma_throughput    four streams read 4 KiB each, 100-cycle memory latency, no backpressure
test_rdma_issue_fair    two streams with a 4 KiB command each, 300-cycle memory latency, ARREADY
                        always high and high on 25 % of cycles: while both have bursts, no
                        stream issues more than two in a row (two tests)
test_rdma_spill         every core's lane-0 stream gets three spill reads (sequence numbers
                        0xFE, 0xFF, 0x00 of its core: the count wraps) and a plain read behind
                        them, the lane-1 streams plain reads only; the spill counts stand
                        still until every lane-1 command is done (no spill AR and no lane-0
                        output meanwhile), then step at random intervals: each spill read's
                        first AR comes after the count allowed it, a core's spill reads issue
                        in order, every beat matches memory
test_rdma_spill_random  spill reads (random streams, older entries too, counts from 0xF0 so they
                        wrap) mixed into random plain reads on every stream, AR, R and output
                        backpressure, counts stepping at random times: the same AR rule for every
                        spill read, every beat checked
test_rdma_spill_deep    every core's lane-0 stream gets one spill read held for its write and four
                        plain reads behind it (a tree lane's most), the lane-1 streams plain reads:
                        every lane-1 command completes while the spill reads are held (with a
                        4-deep stream FIFO the fifth command blocked the shared command input)
======================  ========================================================================

The spill tests fail with the hold removed from the splitter's load (mutation run on a copy of
the source, not kept).

Measured (both configurations, all eleven tests of the nine modules pass; ``make -C
dv/unit/rdma``): with four streams (0, 2, 4,
6) reading 4 KiB each from a memory with 100-cycle latency, RVALID && RREADY was high on 1024 of
1125 aclk cycles from the first AR to the last R beat (0.910) in the Datacenter-RoT configuration.
The Secure-boot configuration (two streams, 2 outstanding bursts of 128 bytes) reaches 0.270; that
figure is bounded by its two outstanding bursts and has no target.

One read stream of a verified job (build option VERIFY)
-------------------------------------------------------

The read DMA has no part in it: the copy of a verified job issues no read command that reaches
this unit, and the primary's commands are ordinary ones. The pairing of the two runs is done in
the engine clock domain after the read-data FIFOs (``hce_vfy_fork``, :doc:`verify`, One read
stream), so with ``VERIFY`` = 0 or 1 this unit, its parameters and its figures are the same.
