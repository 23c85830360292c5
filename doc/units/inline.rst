AXI4-Stream inline path (hce_inline)
====================================

``hce_inline`` (aclk) takes packets from one AXI4-Stream subordinate port, stores each packet
in a SECDED packet buffer, makes each packet a hash job whose read stream comes from the buffer,
and forwards the packets on an AXI4-Stream manager port: in APPEND mode with the digest appended
as trailing beats, in RECORD mode cut-through with the digest and a completion record written
to memory. The packets of one serial stream so hash in parallel on every lane of every core.
The whole path is a build option: top-level parameter ``INLINE_EN`` (default 0).

What is built is listed under `State of the implementation`_ at the end of this page; the rest
of the page is the specification of the whole path.

Files
-----

.. list-table::
   :header-rows: 1

   * - File
     - Content
   * - ``rtl/inline/hce_inline_pkg.sv``
     - profile, packet-table, job, TUSER and buffer-word types; profile field encodings
   * - ``rtl/inline/hce_inline.sv``
     - the unit's top: ingress, packet table, buffer, egress, hash reader, digest writer
   * - ``rtl/inline/hce_inline_ing.sv``
     - ingress: TID lookup, classification and profile snapshot at the port, input skid buffer,
       byte counts, too-long and space checks, buffer writes
   * - ``rtl/inline/hce_inline_ptab.sv``
     - packet table in arrival order, free-space accounting, job offer, release
   * - ``rtl/inline/hce_inline_buf.sv``
     - packet buffer: SECDED 1R1W RAM, read- and write-port arbitration, scrubbing
   * - ``rtl/inline/hce_inline_egr.sv``
     - egress: arrival-order output, APPEND digest beats, RECORD cut-through, TUSER
   * - ``rtl/inline/hce_inline_rd.sv``
     - hash reader: per-stream read state, TKEEP compaction into packed read beats
   * - ``rtl/inline/hce_inline_dgst.sv``
     - digest writer: output words of inline jobs into the packet's digest slot
   * - ``rtl/inline/hce_inline_route.sv``
     - job path at the top level: the offer to the queue manager, read-command, read-data and
       output-word routing by the job-table inline flag
   * - ``rtl/inline/hce_inline_erst.sv``
     - engine-only reset boundary between the unit and the aclk-domain units (cut window,
       masks, engine reset request and abort)
   * - ``dv/assert/hce_axis_chk.sv``
     - AXI4-Stream protocol checker, bound on both stream ports

Parameters
----------

==================  ==========================================================================
Parameter           Meaning (checked at elaboration)
==================  ==========================================================================
INLINE_EN           0 or 1. 0: no inline logic, the stream ports are tied off (s_axis_tready
                    low, m_axis_tvalid low), FEATURE bit 19 (FEAT_INLINE) reads 0
AXI_DATA_W          64 or 128 (the AXI4 data width is also the stream data width); BB =
                    AXI_DATA_W / 8 bytes per beat
INLINE_BUF_BYTES    packet buffer, power of 2, 4096..65536; DEPTH = INLINE_BUF_BYTES / BB
                    words. Packets longer than the buffer pass (too-long rule)
INLINE_PKTS         packet-table entries (packets in the buffer), power of 2, 4..32
NUM_CORES           1..4; NUM_STREAMS = 2 * NUM_CORES read streams, as the read DMA
==================  ==========================================================================

Configurations: Datacenter-RoT uses ``INLINE_BUF_BYTES`` = 32768 (2,048 words of 128-bit data)
and ``INLINE_PKTS`` = 16. Both shipped configurations keep ``INLINE_EN`` = 0 until the whole
path passes its top-level tests; ``rtl/cfg/datacenter_rot_inline.f`` sets it to 1 for lint,
elaboration and a top-level test subset meanwhile. Secure-boot keeps ``INLINE_EN`` = 0 for the
release: its single core and 2 queues give no parallel lanes for one stream, which is the
purpose of the path, and a 32 KiB buffer would more than double its RAM. An integrator who
needs the stream port on Secure-boot sets ``INLINE_EN`` = 1 with a 4 KiB buffer.
Datacenter-RoT is the configuration the path is for (storage traffic on a root of trust with
four cores): it turns ``INLINE_EN`` on once the integrated path passes its top-level tests and
meets the throughput figure below, at the cost of one 2,048 x 155-bit RAM (the packet buffer),
the packet table and the hash reader's per-stream state; until then a build that turns it on is
not a shipped configuration.

Interfaces
----------

All signals are in aclk. The stream ports, like the AXI4 and AXI4-Lite ports, are reset by
``aresetn`` only (the port reset): an engine-only reset leaves them and the packets in the unit
as they are (Reset and flush). They form their own group at the end of ``hce_top``'s port list.

=====================  ======  ================================================================
Port                   Dir     Meaning
=====================  ======  ================================================================
s_axis_tvalid          in      subordinate stream: beat valid
s_axis_tready          out     beat taken (from flops: the input skid buffer's room and the
                               enable gate)
s_axis_tdata           in      AXI_DATA_W bits, byte i in bits 8i+7:8i
s_axis_tkeep           in      BB bits; a byte with TKEEP low is a null byte
s_axis_tlast           in      last beat of the packet
s_axis_tid             in      4 bits: the stream profile of the packet (sampled on its first
                               beat; TID changes inside a packet are ignored)
m_axis_tvalid          out     manager stream: beat valid (from a flop)
m_axis_tready          in      beat taken
m_axis_tdata           out     AXI_DATA_W bits
m_axis_tkeep           out     BB bits
m_axis_tlast           out     last beat of the packet (after the digest beats in APPEND)
m_axis_tid             out     the packet's TID
m_axis_tuser           out     10 bits, ``hce_inline_tuser_t``: [0] digest beat, [8:1] status,
                               [9] poison
=====================  ======  ================================================================

TSTRB is not used (every byte with TKEEP high is a data byte). TUSER fields: *digest* is set on
every appended digest beat; *poison* is set on a beat whose buffer word had an uncorrectable
error (its TDATA is then not defined, TKEEP and TLAST are those stored); *status* is
``hce_status_e`` of the packet on the beat with TLAST and zero on every other beat. A packet's
status is the first of: STREAM_TID or ABORTED at its first beat, PACKET_TOO_LONG, DATA_ECC from
a poisoned beat of its own output, the hash status (APPEND only). The output stream keeps AXI4-Stream's rules: TVALID never falls before the transfer and
the beat is stable while stalled (checked by ``hce_axis_chk`` on both ports).

Null bytes: the hash skips every null byte; the output forwards every data beat exactly as it
came, TDATA and TKEEP unchanged, null bytes included. A beat with TKEEP all low is legal; a
packet whose beats are all null is a zero-byte message (its digest is the empty message's).

Stream profiles
---------------

Sixteen profiles, selected by the packet's TID, each 32 bytes of CSRs at ``0x600 + 32 * tid``
(:doc:`../registers`, inline stream registers). A profile holds:

* enable; mode APPEND (0) or RECORD (1);
* operation HASH, HMAC or KMAC and the algorithm (``hce_alg_e``); output length in bytes (0:
  the algorithm's default, as a descriptor's ``out_len`` = 0); SHAKE, cSHAKE and KMACXOF take
  any length up to 256 bytes in APPEND and up to the slot size in RECORD;
* key slot (HMAC, KMAC); the key store's policy check runs at each job's key acquire, as for
  memory jobs;
* the auxiliary pointer and the two string lengths of cSHAKE (N, S) and KMAC (S), as in a
  descriptor, at most 128 bytes in all. The strings are read once, when software sets the
  profile's enable, into the profile's 128-byte entry of the string cache (a SECDED RAM of the
  inline unit); every job of the profile reads its auxiliary segment from that entry. ENABLE
  reads 1 only once the read has completed; a bus error on it leaves the profile disabled and
  logs DATA_BUS;
* the bound queue: the queue whose CQ takes the RECORD completion records and whose error
  policy (HALT or CONTINUE) applies to the profile's packets;
* the maximum packet length in hashed bytes;
* the WRR weight of the profile's jobs in the job arbitration;
* RECORD: the digest ring: base address, slot size in bytes and slot count.

A packet takes a snapshot of its profile in the cycle the port takes its first beat (kept with
the beat in the ingress, then in its packet-table entry), so a profile that is disabled or
changed while packets are in flight finishes those packets with the old settings. Writes to the
fields of an enabled profile other than clearing its enable are ignored (and answer OKAY).
Clearing enable takes effect at the next first beat that the port takes.

A profile is *unknown* when enabled with an operation or algorithm the build does not run, an
operation other than HASH, HMAC and KMAC, or an algorithm that does not fit the operation (as
DESC_INVALID for a descriptor). Disabled and unknown TIDs are handled as stream errors below.

Packet buffer
-------------

One SECDED 1R1W RAM behind ``hce_ecc_ram_2p`` (and so the RAM wrapper), DEPTH words. A word
is one stream beat, ``hce_inline_word_t``: TDATA, TKEEP, TLAST and a digest flag
(AXI_DATA_W + BB + 2 bits; 146 data bits and 155 code bits at 128 bits). Injection (RAM id
``RAM_PKT_BUF`` = 7), correctable and uncorrectable counters, error-log records and background
scrubbing are those of the other SECDED RAMs (``hce_inj_regs``, ``hce_scrub_ctl``, the RAS
unit). The scrubber reads only in free read-port cycles and skips words outside the live region
(between the free pointer and the write pointer).

Organisation: a ring of DEPTH words with a write pointer ``wr_ptr`` and a free pointer
``free_ptr`` (pointers carry one wrap bit, so full and empty are told apart). Packets occupy
consecutive words in arrival order; an APPEND packet is followed by its digest slot of
``ceil(out_len / BB)`` words. ``used = wr_ptr - free_ptr + reserve``, where ``reserve`` is the
digest slot of the packet being written, counted from its first beat and placed after its last
beat (the write pointer skips it at TLAST).

Ports, one access each per aclk:

* write port: the digest writer, then the ingress, then scrub write-backs. A job writes at
  most ``ceil(256 / BB)`` digest words, so the ingress loses one cycle per digest word; it
  never waits for space behind a digest write (the slot was reserved at the first beat).
* read port: egress and hash reader in round robin when both request, the scrubber in cycles
  neither uses. The port gives one beat per aclk; egress and hash together need two reads per
  input beat, so the sustained input rate with both active is half a beat per aclk (4 GB/s at
  128 bits and 500 MHz), above what four cores hash (two 64-byte SHA-256 blocks per 72 eclk per
  core: 2.8 GB/s at 400 MHz).

Free-space accounting and release: a packet's words are released when the packet has left
(egress past its last word, digest beats included) and its hash has read it (the hash reader
past its last word, or the hash ended, was cancelled or is not needed). Release runs word by
word for the oldest packet in the table (the head): ``free_ptr`` advances to the nearer of the
egress and hash positions inside the head packet, and to the packet's end, digest slot
included, once both are past it. The positions are compared as distances from ``free_ptr``:
every position that still matters lies between ``free_ptr`` and ``wr_ptr``, at most DEPTH words
ahead, so the comparison is exact for a packet of any length (a packet many buffers long flows
through once its hash and egress both run). A packet to be hashed holds its words from its
first beat, also before its job is taken. The head entry retires (and may be reused) once the
egress has issued all its words and its TLAST beat has left the read pipeline, the offer
register has passed it, and its job, if taken, has sent its STATUS word, so a late STATUS word
never meets a reused entry.

Packet table
------------

INLINE_PKTS entries in arrival order (a ring: head = oldest, tail = next free). An entry holds
the profile snapshot, TID, start word, last word, hashed byte count, the state flags (input
complete, job offered, job taken, hash ended, digest ready, egress done), the packet status and
poison. A first beat with no free entry waits (s_axis_tready low); entries free in arrival
order as packets are released, so no packet waits for a later one.

Job creation and the job length
-------------------------------

A packet becomes a job once its first block is in the buffer, that is once it holds at least
the algorithm's block (64 bytes for SHA-224/256, 128 for SHA-384/512 and its variants, the rate
for SHA-3, SHAKE, cSHAKE and KMAC) of hashed bytes, or at TLAST, whichever comes first. A lane
so may start before TLAST.

The packet table has one offer register, loaded in arrival order with the oldest packet that
qualifies and not yet offered; a loaded offer is stable until the job arbiter takes it, so the
job's length is decided when the offer is loaded:

* If TLAST is in when the offer is loaded, the job has its exact byte count; it
  is an ordinary job of that length, pairs as memory jobs do (two SHA-224/256 jobs on one
  core), and a zero-byte packet issues no read.
* Otherwise the job is *open* (``len_open`` set): its ``src_len`` is the profile's maximum packet
  length, and the streaming-last rule applies: the hash reader ends the job's read stream at
  the packet's last hashed byte with ``last`` on that beat, however long the read command was,
  and the padding lane of an open job takes a beat with ``last`` as the end of the message
  (the Merkle-Damgard length field and the sponge padding come from the lane's byte counter, as
  for a session's last part). A job taken before TLAST has at least one block of bytes, so its
  stream always has at least one beat.
* An open job is offered only while its packet is the oldest packet whose hash has not ended,
  and it runs on a core of its own (it never pairs: a paired partner waits for it in lockstep
  at block boundaries, and its data may wait for buffer space that the partner's packet holds).
  Under load the offer register waits for the job ahead of it to be taken, by which time the
  packet's TLAST is normally in, so jobs pair normally; an open job occurs when the engine is
  idle.
* A packet that is cancelled (too-long, flush) before its offer is loaded is skipped; one that
  is cancelled while offered stays offered, and its read stream ends poisoned at once.
* A job's STATUS word comes after its read stream has ended (the cluster drains a stream it
  stops reading, as for memory jobs); a job that reads nothing (zero bytes, or an error before
  the read) releases the packet's words with its STATUS.

Job arbitration: the inline unit is one more requester of the queue manager's weighted
round-robin, after the queues, with the WRR weight of the profile of the job on offer. A taken
job takes a job id from the job window like a memory job; its job-table entry carries the
packet-table index and the inline flag. Its read commands (source: the packet; auxiliary: the
profile's string-cache entry) go to the hash reader instead of the read DMA; the read-command
arbiter routes them by the job-table inline flag.

Hash reader
-----------

One read state per stream (packet, word position, compaction carry). Round robin among streams
that have a command, a credit in their output buffer, and a word to read: a word below the
write pointer, or the packet's end. Each word read is compacted (the kept bytes of the beat
moved to the low end, in order) and merged with the stream's carry into packed beats (bytes
from byte 0, ``nbytes`` valid) on the stream's read-data path: the same per-stream output
buffer, read-data crossing and stream FIFO as the read DMA's beats (a mux in front of the
crossing takes whole commands from one source at a time). The last beat of a packet is held
until the packet's end is known, so it always carries ``last``. An uncorrectable word poisons
the beat (``poison``, ``bus_err`` = 0: DATA_ECC); a flushed, aborted or too-long packet ends
its stream with a poisoned ``last`` beat.

APPEND output
-------------

The egress serves packets in arrival order. An APPEND packet leaves once its digest is known:
its hash has ended OK and its digest words are in its digest slot. The egress then reads its
data words and its digest words back to back: the data beats as they came, with TLAST cleared
on the packet's own last beat; then ``ceil(out_len / BB)`` digest beats with TUSER digest set,
TKEEP all high except on a partial last digest beat (low bytes kept), TLAST and the status on
the last one. A packet whose hash ended with an error leaves without digest beats: TLAST and
the status on its own last beat.

Digest path: the output words of an inline APPEND job (its digest, then its STATUS word) are
routed by the job-table inline flag from the output FIFO to the digest writer instead of the
write DMA; the writer packs them into beats and writes them into the packet's digest slot. The
STATUS word ends the hash: the job id returns to the free list, no completion record is
written. Latency of a 64-byte SHA-256 APPEND packet from TLAST in to the last digest beat out is
measured at the top level (INFO).

RECORD output
-------------

The egress forwards a RECORD packet's data cut-through: each word leaves as soon as it is in
the buffer (a word below the write pointer), in arrival order. TLAST leaves with the packet's
own last beat and carries the stream-level status (OK, STREAM_TID, PACKET_TOO_LONG, DATA_ECC);
the hash's status goes to the CQ. The job's destination is the profile's digest ring slot:
``base + index * slot_size``, formed by a running address that adds the slot size per packet
and returns to the base when the index reaches the count (no multiply); the index starts at 0
when the profile is enabled. The write DMA writes the digest there; the completion writer
writes a record to the bound queue's CQ with the packet's hashed byte count in the output byte
count field, the packet index in the tag field and the job's status. A RECORD job takes a CQ
reservation of the bound queue before it is taken, like a memory job; a halted bound queue
stops the profile's jobs (next section).

Too-long rule
-------------

No packet ever waits for itself:

* A packet whose hashed byte count exceeds the profile's maximum packet length turns
  *too-long* at that beat.
* An APPEND packet that needs a word that is not free turns too-long when it is the head of the
  packet table (nothing older holds space, so only its own leaving could free space). When it
  is not the head, the ingress waits: older packets are complete, and their hashes and egress
  never depend on the input.

From the turn on, a too-long packet is forwarded without a digest: the egress sends its data
cut-through (as in RECORD), its digest slot is skipped, and TLAST carries PACKET_TOO_LONG
(``ST_PACKET_TOO_LONG`` = 0x13). Its job, if not taken, is withdrawn; if taken, its read stream
ends poisoned, and the job's own status is replaced by PACKET_TOO_LONG. An error-log record is
written (ERR_CAUSE bit 7). RECORD: the same, and the CQ record carries PACKET_TOO_LONG with no
digest written. A RECORD packet never turns too-long for space: its words are released as its
hash and egress pass them.

Deadlock freedom, argued: the only packet whose words are incomplete is the one being written
(the newest); every older packet's hash depends only on the engine, and its egress only on
m_axis_tready. An open job is taken only when every older hash has ended, and never pairs, so
no hash waits for the newest packet's input except its own. The newest packet waits for space
only while older packets hold it, or turns too-long.

Errors
------

=============================  ================================================================
Event                          Effect
=============================  ================================================================
TID disabled or unknown        packet forwarded unhashed cut-through, TLAST status
                               ``ST_STREAM_TID`` (0x14), error-log record, error counter
uncorrectable buffer word      the beat leaves with TUSER poison; the packet's status is
                               DATA_ECC (its hash, which read the same word, ends DATA_ECC); no
                               digest beats; the bound queue's policy applies (HALT halts it)
key slot empty, policy         APPEND: the status in TUSER, no digest beats. RECORD: the status
mismatch, zeroized             in the CQ record, no digest written. Same statuses as memory jobs
too-long                       above
bound queue halted             packets of its profiles whose first beat the port takes while the
                               queue is halted pass unhashed, status ``ST_ABORTED``
=============================  ================================================================

The unit writes one error-log record for every packet that leaves (or is dropped) with a
non-OK TUSER status, when its entry retires: status, TID, the bound queue (0 for STREAM_TID)
and the packet index (the count of packets received before it, 16 bits, wrapping; the tag field
of the record). A RECORD job's own non-OK status is logged by the completion writer with its CQ
record, as for memory jobs. Uncorrectable buffer words are counted under ``RAM_PKT_BUF`` by the
RAS unit from the buffer's ECC events. ERR_CAUSE bit 7 (ERR_CAUSE_STREAM) rises for STREAM_TID
and PACKET_TOO_LONG records.

Reset and flush
---------------

* ``aresetn``: the unit comes back empty, every profile disabled.
* Engine-only reset (``eresetn`` alone): the unit is on the port reset and is not reset; the
  units it works with (queue manager, routing, CSR block with the profile and INL_CTRL
  registers) are, from the AXI port guard's acknowledge on. ``hce_inline_erst`` opens a *cut
  window* with that acknowledge and closes it once the aclk-domain reset, seen through a
  two-flop synchronizer, has been released (three aclk cycles after the release); in the
  window no job offer, read command, read beat or output word passes between the unit and
  those units, the unit sees its profile, INL_CTRL, scrub, injection and halted-queue inputs at
  0, and no packet-table entry retires (its error-log record would meet a log in reset). At
  the window's first cycle every packet whose job was taken and whose STATUS word has not come
  is ended (its digest words and STATUS never come); the hash reader drops its streams and
  empties their output FIFOs, and the digest writer forgets the partial digests. APPEND packets
  leave without digest beats with ``ST_ABORTED``; RECORD packets keep their stream status and
  write no record. A job offer stays offered (the offer register is kept). A packet is
  classified in the cycle the port takes its first beat, from the profile, the engine reset
  state and the bound queue's halt of that cycle: a packet whose first beat was taken before
  the engine reset request keeps its profile, also while its beats still wait in the ingress,
  and, if its job was not yet taken, is hashed once the engine is back (CTRL.enable set
  again); packets whose first beat is taken from the engine reset request (``eresetn`` low,
  synchronized) to the end of the window pass unhashed with ``ST_ABORTED`` whatever their
  profile. Buffer contents are kept and leave in order; a beat offered on m_axis stays offered
  until it is taken. The registers come back at their reset values, so s_axis_tready is low
  after the window until software sets INL_CTRL.enable again (below); software sets the
  profiles before that.
* INL_CTRL.enable: s_axis_tready is high only while INL_CTRL.enable is set, seen one cycle
  later (the unit sees it at 0 in the cut window), and the input skid buffer has room. A beat
  that the port is holding back (TVALID high, TREADY low) when the enable falls stays on the
  port and is taken only after software sets INL_CTRL.enable again; beats already taken go on
  as usual.
* Flush (``INL_CTRL.flush``, set by software, cleared by the unit when done): the ingress
  closes the packet it is receiving (its entry ends at the words written) and discards the
  rest of it through its TLAST (s_axis_tready high for those beats), and takes no new packet
  while the flush runs; every packet in the table is dropped with status ``ST_ABORTED`` (one
  error-log record each; the record of a packet whose status was already set, STREAM_TID or
  PACKET_TOO_LONG, keeps that status, as the first error stands): packets whose beats the
  egress has read leave with those beats, the one leaving is ended, after the beats already
  read, with one null beat (TKEEP all low) with TLAST and ``ST_ABORTED`` (also for a packet
  whose record keeps STREAM_TID or PACKET_TOO_LONG), the others never leave; hash streams
  in flight end poisoned; digest words of flushed packets are discarded, their STATUS words
  still end their hashes. ``INL_STATUS.flush_busy`` stays set until the table is empty.

State of the implementation
---------------------------

Built and tested in ``dv/unit/inline`` (``make test-inline.dc``, ``make test-inline.small``,
``make test-inline.w64``):
the ingress, packet table, packet buffer with injection and scrubbing, egress in both modes
with digest beats, the hash reader with TKEEP compaction and the streaming-last rule on its
side, the digest writer, the too-long rule, TID errors, flush, the engine-abort input
(``test_inline_abort``), a packet's classification at its first beat's take while that beat
waits inside the unit or on the port across an engine-only reset or a profile change
(``test_inline_ereset_held``); the AXI4-Stream checker bound on both ports and an invariant
and cover checker inside. The unit's profile inputs are ports; the bench drives them and
stands in for the engine (it takes the offers, reads the streams, hashes them with hashlib and
returns digest and STATUS words). The bench runs HASH profiles only: HMAC and KMAC profiles
differ from HASH ones only in the job fields the unit passes through.

Built at the top level (``INLINE_EN`` = 1, configuration ``rtl/cfg/datacenter_rot_inline.f``,
linted and elaborated by ``make lint`` and ``make elab``; top-level suite
``make test-top-datacenter_rot_inline``):

* the stream port group at the end of ``hce_top``'s port list (ports tied off with
  ``INLINE_EN`` = 0: ``s_axis_tready`` and every ``m_axis_*`` output constant 0);
* ``hce_inline`` in the bus domain (``hce_bus_top``), with the profile CSRs and global
  registers in the CSR block (``hce_csr_inl``, :doc:`../registers`, inline stream registers)
  and FEAT_INLINE in REG_FEATURE;
* the RAS paths of the packet buffer: injection (RAM id 7 on the bus-domain copy of
  REG_INJECT), correctable and uncorrectable counts in CORR_CNT[7], scrub reports as no-job
  records, and the unit's packet records through a 4-entry FIFO into the error log (record
  format in :doc:`../registers`), with ERR_CAUSE bit 7 for STREAM_TID and PACKET_TOO_LONG;
* the AXI4-Stream checker: ``dv/assert/hce_inline_bind.sv`` binds ``hce_axis_chk`` to both
  ports of ``hce_inline``, whose ports are the top-level stream ports wired straight through,
  so every top-level test of the inline configuration runs it on both top-level streams.

* the job path of closed-length APPEND jobs (``rtl/inline/hce_inline_route.sv`` and the
  queue manager's launch stage): the unit's offer is one more requester of the queue
  manager's WRR (``hce_qm_arb`` with ``NUM_QUEUES`` + 1 requesters, the inline one last) with
  the weight of the offered job's profile snapshot. Its grant reads no descriptor: the
  launch stage builds the entry from the offer (a one-shot job: operation, algorithm, key slot
  and output length of the snapshot, ``src_len`` the packet's hashed bytes, tag and SQ index
  the packet index) and carries it beside the two descriptor-read stages, so it enters the
  launch FIFO in grant order; it takes a job id from the job window and leaves on the job
  port like a memory job. No queue state moves for it (no CQ reservation, no SQ head, no
  completions-outstanding count, no queue mark). The job-table write carries ``inl`` and the
  packet index into the route's inline-flag table (indexed by job id); the write DMA's copy is
  not written for inline jobs;
* read-command routing by that table: commands of inline jobs go to the hash reader, the
  others to the read DMA. Per stream the route counts the commands in flight and their source;
  the read-data mux in front of the crossing selects that source, so each stream takes whole
  commands from one source in command order, onto the same read-data crossing and stream
  FIFOs as the read DMA's beats. A command from the other source waits until the stream's
  commands in flight have ended (a lane starts its next job's read only after its last job's
  stream has ended, so the wait is normally zero);
* output-word routing by the same table: the digest words and the STATUS word of an inline
  job go to the digest writer (APPEND digest beats in TUSER, TLAST on the last, packets in
  arrival order) instead of the write DMA; the STATUS word ends the hash and returns the job
  id to the queue manager (merged with the completion writer's returns, a collision held one
  cycle), no completion record is written;
* the engine-only reset (Reset and flush): ``hce_inline`` on the port reset, ``hce_inline_route``
  on the aclk-domain reset, and ``hce_inline_erst`` between them: ``eng_busy_i`` from the engine
  reset request (``port_req`` of ``hce_reset``) or the cut window, ``eng_abort_i`` at the port
  guard's acknowledge, ``eng_cut_i`` the cut window.

Options of the integration (parameters of ``hce_inline``, both 1 in the unit bench and 0 at the
top level until the missing parts are built): ``OPEN_JOBS`` = 0 offers a packet only once its
TLAST is in (every job has its exact length; the padding lane's open-length rule and the
dispatcher's no-pairing rule for open jobs are not built); ``RECORD_HASH`` = 0 passes RECORD
packets unhashed cut-through with ``ST_ABORTED`` on TLAST and an error-log record (RECORD
digest-ring writes and CQ records are not built). A consequence of closed-length jobs: an
APPEND packet is hashed only once it is wholly in the buffer, so a packet longer than the free
space turns too-long at the head (as specified), and a lane cannot start before TLAST.

Top-level tests (``dv/top``, configuration ``datacenter_rot_inline``, all run by ``make
test-top-datacenter_rot_inline``): ``test_inline_regs`` (register rules), ``test_inline_errors``
(disabled and unknown TIDs with random null bytes and back-pressure on both streams, single- and
double-bit packet-buffer injection, flush with the output held), ``test_inline_append`` (random
APPEND HASH packets of 0 to 8 KiB on random TIDs, random null bytes and back-pressure on both
streams, too-long packets by maximum length and by buffer size, disabled TIDs, against hashlib),
``test_inline_latency`` (64-byte SHA-256 APPEND, TLAST in to last digest beat out: 234 aclk,
the largest of five, INFO), ``test_inline_perf`` (4 KiB SHA-256 APPEND back to back, measured as
``test_pair_perf`` measures: 81.05 eclk per two blocks per core, worst core 116.96, against the
target of 72: missed), ``test_inline_mixed`` (APPEND packets beside random memory jobs on every
queue, both checked), ``test_inline_random`` (the acceptance test of the whole path, both
modes; its RECORD packets leave ABORTED without ring digests until RECORD is built, so it stays
a known failure), ``test_inline_ereset`` (an engine-only reset with 2 to 5 held APPEND packets,
the output held, before and after m_axis offers a beat, jobs taken and not taken: the offer
stays, every packet leaves in order with its digest or ABORTED without digest beats, against
hashlib), ``test_inline_ereset_held`` (an engine-only reset with the packet table full, the
17th packet whole in the input skid buffer and the 18th packet's first beat held back on
s_axis: the 17th packet is hashed once the engine is back, the held beat is not taken while
INL_CTRL.enable is 0, every packet leaves OK with its digest, against hashlib),
``test_inline_enable_toggle`` (INL_CTRL.enable cleared and set every 1 to 12 aclk while 24
packets stream back to back: every digest right, no assertion fails) and
``test_inline_status_count`` (INL_STATUS read with the output held, after packets in and after
whole packets out, past 72 packets so that the table pointers wrap: the packets in the table,
the idle bit and flush busy; every packet against hashlib).

Why the throughput figure is missed: the 32 KiB buffer holds at most seven 4 KiB APPEND packets
with their digest slots (4,096 + 32 bytes each), and an APPEND packet keeps its words until its
digest has left, so at most seven of the eight lanes hold a job (392 single-lane blocks in the
window). Closed-length jobs also start only at TLAST. Eight 4 KiB APPEND packets in flight need
more than 32 KiB of buffer; open-length jobs do not change that count.

Not built: the string cache and its read at profile enable (PRF_CTRL[0] reads 1 at once), the
open-length rule in the padding lane and the no-pairing rule for open jobs in the dispatcher
(so ``OPEN_JOBS`` = 0 at the top level), RECORD digest-ring writes, the digest-ring index
(INL_RING_IDX reads 0) and CQ records (so ``RECORD_HASH`` = 0: RECORD packets pass with
ABORTED), the HALT policy of the bound queue for inline packets (the unit takes the queues'
halted flags; no inline job can end with an error that halts a queue yet), HMAC and KMAC
profiles at the top level (their job fields pass through, untested; KMAC and cSHAKE strings
need the string cache). Not met or not measured: see the top-level tests above for the
64-byte APPEND latency (``test_inline_latency``, INFO) and the throughput figure
(``test_inline_perf``); the mixed-traffic shares are not measured. ``INLINE_EN`` is therefore 0
in both shipped configurations.
