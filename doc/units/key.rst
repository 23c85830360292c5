Key store (hce_key_store) and the key-load path
===============================================

The key store (eclk) keeps ``NUM_KEYS`` write-only key slots of up to 64 bytes in one
SECDED-protected single-port RAM, with each slot's valid bit, length, policy and generation in
flops. It takes loads and zeroizes from the key-load FIFO, checks each HMAC or KMAC job's
ACQUIRE against the slot's state and policy, streams the key to the lane that holds the slot
(FETCH), counts holders per slot, and waits for them to drain before it changes a slot; an
operation that waits for its slot is set aside so that operations on other slots go on. The
contract with the clusters and the rest of the engine is :doc:`../interfaces`, section "Chain,
tree, key and MAC channels" (Key store, Ordering of loads, Key use in the cluster); the payloads
(``hce_key_load_t``, ``hce_key_req_t``, ``hce_key_rsp_t``, ``hce_key_beat_t``,
``hce_key_policy_t``) are in ``hce_pkg``.

Parameters: ``NUM_KEYS`` (2 to 16) and ``NUM_CORES`` (1 to 4), checked at elaboration.
Datacenter-RoT: 16 and 4 (RAM of 128 words); Secure-boot: 2 and 1 (16 words).

Files
-----

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``hce_key_store``
     - top level: cluster request arbiter, RAM port priority, RAM (``hce_ecc_ram_1p``), scrub
       controller (``hce_scrub_ctl``), injection gate, scrub tags
   * - ``hce_key_slots``
     - slot metadata, holder registers, the ACQUIRE check and answer register, kills
   * - ``hce_key_fetch``
     - FETCH streams (one per cluster), their round robin on the RAM read, beat FIFOs
   * - ``hce_key_beat_fifo``
     - beat FIFO of one stream (4 entries, each zeroed when its beat is taken)
   * - ``hce_key_load``
     - load and zeroize engine: pending slots, waiting-zeroize bits and the parked-load
       register, the eight slot writes
   * - ``hce_key_load_arb`` (``rtl/csr``, aclk)
     - sideband input register, round robin of it and the CSR staging register into the
       key-load FIFO

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 32 8 60

   * - Port
     - Dir
     - Function
   * - ``clk_i``, ``rst_ni``
     - in
     - eclk and its asynchronous reset (active low)
   * - ``load_valid_i``, ``load_ready_o``, ``load_i``
     - in/out/in
     - ``hce_key_load_t`` at the head of the key-load FIFO (first-word fall-through)
   * - ``req_valid_i[c]``, ``req_ready_o[c]``, ``req_i[c]``
     - in/out/in
     - per cluster: ``hce_key_req_t`` (ACQUIRE, FETCH, RELEASE with lane, slot, job op and
       algorithm)
   * - ``rsp_valid_o[c]``, ``rsp_o[c]``
     - out
     - per cluster: ``hce_key_rsp_t`` (lane, status, len, gen), one per ACQUIRE, no ready
   * - ``beat_valid_o[c]``, ``beat_ready_i[c]``, ``beat_o[c]``
     - out/in/out
     - per cluster: ``hce_key_beat_t`` of a FETCH (lane, data, nbytes, last, err)
   * - ``key_kill_o[c][l]``
     - out
     - level: lane l of core c holds a pending slot
   * - ``slot_valid_o``, ``slot_pending_o``
     - out
     - per slot: holds a key (``KEY_STATUS``); a load or zeroize waits or runs
       (``KEY_PENDING``)
   * - ``init_done_o``
     - out
     - the RAM is initialized (low for ``NUM_KEYS`` x 8 cycles after reset)
   * - ``inj_i``, ``inj_fired_o``
     - in/out
     - ``hce_ecc_inj_t`` of ``RAM_KEY``; fired in the cycle of the load or zeroize write that
       took it
   * - ``scrub_i``
     - in
     - ``hce_scrub_ctrl_t``, engine copy of ``REG_SCRUB_CTRL``
   * - ``scrub_valid_o``, ``scrub_addr_o[15:0]``
     - out
     - report of an uncorrectable word that no job read, at this RAM word address (no-job
       record; the scrub controller's report rule, :doc:`common`)
   * - ``evt_o``
     - out
     - ``hce_ecc_evt_t`` of every RAM read with a corrected or uncorrectable word (FETCH and
       scrub reads), RAM word address ``{slot, word}``

Slots and holders
-----------------

Per slot: ``valid``, ``len`` (0..64), ``policy`` (8 bits), ``gen`` (8 bits, wraps). All reset to
zero. Per (core, lane): a holder register (valid, slot). A slot's user count is the number of
holder registers that name it; it is never stored, so it cannot drift from the holders.

Requests are taken round-robin over the clusters (``hce_rr_arb``), one per cycle in all; a
FETCH of a cluster whose previous FETCH still streams is not eligible, so that cluster's later
requests wait behind it (one FETCH streaming per cluster). ``req_ready_o`` is the combinational
grant; the requester must not make ``req_valid_i`` depend on it.

* ACQUIRE taken in cycle t: the answer is registered and on ``rsp_*`` in t + 1. Status, in this
  order: ``ST_KEY_EMPTY`` (slot not valid, or a slot at or above ``NUM_KEYS``),
  ``ST_KEY_ZEROIZED`` (the slot is pending), ``ST_KEY_POLICY`` (see the table), ``ST_OK`` with
  the slot's len and gen; with ``ST_OK`` the lane holds the slot from t + 1.
* RELEASE taken in t: the lane holds nothing from t + 1 (whatever slot it names).
* FETCH taken in t: a stream of ceil(len / 8) beats of the slot (none for an empty key). The
  beats carry the key only if the lane holds the slot and the slot is valid and not pending in
  t; otherwise every beat carries zero data (the lane will be killed or has no right to the
  key). Bytes at and above ``nbytes`` are zero in every beat. The cluster takes every beat of
  a FETCH it sent, also after a kill or its RELEASE (contract): a load or zeroize of the slot
  waits for the slot's streams, so an untaken stream would hold up the key-load FIFO.

Policy table (``hce_key_policy_t``; the ``sideband`` bit, the ``sideband_only`` bit (bit 1, used
by the key-load arbiter: register map page, Locks) and the reserved bits grant nothing):

.. list-table::
   :header-rows: 1

   * - Job op and algorithm
     - Policy bit needed
   * - HMAC with SHA-224 or SHA-256
     - ``hmac_sha256``
   * - HMAC with SHA-384, SHA-512, SHA-512/224 or SHA-512/256
     - ``hmac_sha512``
   * - KMAC with cSHAKE128 (KMAC128)
     - ``kmac128``
   * - KMAC with cSHAKE256 (KMAC256)
     - ``kmac256``
   * - any other op or algorithm
     - none (always ``ST_KEY_POLICY``)

``masked_only`` (bit 6, ``hce_key_policy_t.masked_only``): in a build with MASKED_KECCAK, an
ACQUIRE whose job is not masked (``hce_key_req_t.masked``, the descriptor's masked flag, which
the cluster sends with every request of the lane's job) gets ``ST_KEY_POLICY`` on such a slot,
after the table's check; a masked job needs the table's bit as well. Without MASKED_KECCAK the
bit grants and refuses nothing (no job can be masked there). The key shares of a masked build
are the section Key shares below.

Loads and zeroizes
------------------

``hce_key_load`` takes the key-load FIFO's operations in order. An operation whose slot is at
or above ``NUM_KEYS`` is taken in the cycle it reaches the head and changes nothing. Otherwise
the head is decoded in the first cycle h in which it is at the head, no other head is decoded
and its slot has no set-aside operation (see below), and:

1. From h + 1 the slot is pending: ACQUIREs answer ``ST_KEY_ZEROIZED``, every lane that holds
   the slot sees ``key_kill_o`` (its job ends ``ST_KEY_ZEROIZED``, the cluster sends RELEASE),
   and FETCHes stream zeros. An ACQUIRE taken before h + 1 is a holder by then, and none is
   granted afterwards.
2. In h + 1 and later, the slot is busy while a lane holds it or a FETCH stream of the slot is
   active (a stream is active until its last read has returned). A busy slot's operation is set
   aside and taken from the FIFO (``load_ready_o``): a zeroize sets the slot's waiting-zeroize
   bit (it carries no key bits), a load moves into the parked-load register (one entry: key,
   len, policy and slot). A load that finds the register occupied stays at the head, pending.
3. Writes: the write engine writes one operation's eight words at a time, in the cycles after
   it starts (RAM port priority over everything else): the key with the bytes at and above len
   zero, or zero for a zeroize. When idle it starts, in this order, the parked load, the lowest
   waiting zeroize, the decoded head, each only when its slot is not busy. A head operation is
   taken in its last write cycle; a set-aside one was taken when it was set aside.
4. In the cycle after the last write the slot shows the new state: a load sets valid, len (a
   len above 64 is taken as 64), policy; a zeroize clears all three; both bump the generation,
   so a session context made with the old key fails its restore (``key_chk``). Pending ends
   unless another operation of the slot waits.

Order per slot: an operation on a slot that has a set-aside operation stays at the head until
that operation is written, so each slot sees its operations in FIFO order; operations on other
slots go on past a set-aside one. What still holds the FIFO: a second operation on a slot whose
operation waits for holders, and a second load that must wait while the parked-load register is
occupied; both wait for a holder's kill and RELEASE (a few cycles), never for a job to end.

An operation on a free slot is therefore taken 9 cycles after it was decoded. The copies of a
key that exist, and when each is cleared: the CSR staging register (cleared when the key-load
arbiter takes it), the key-load arbiter's sideband input register (zeroed in the edge the FIFO
takes it), the key-load FIFO entry (``hce_async_fifo`` with ``CLEAR``: zeroed by the write
domain once the synchronized read pointer has passed it, a few aclk cycles after the store took
the operation), the parked-load register (zeroed in the edge of its last write), the slot's RAM
words (cleared by a zeroize), the FETCH beat FIFO entries (zeroed in the edge their beat is
taken) and the cluster's two-entry beat buffer (zeroed in the edge the padding unit takes or
drops the beat). The RAM wrapper's decode register holds the last word read until the next read.
No port of the store, of the engine registers or of the CSR block returns key bits; ``KEY_DATA``
reads 0.

ECC, injection and scrub
------------------------

The RAM is an ``hce_ecc_ram_1p`` of ``NUM_KEYS`` x 8 words of 64 bits (Hsiao (72,64)), address
``{slot, word}``, read data two cycles after the read. Port priority per cycle: load or zeroize
write, FETCH read, scrub write-back (and the initialization writes), scrub read.

* A FETCH read with a corrected word: the beat carries the corrected data; ``evt_o`` reports
  it. With an uncorrectable word: the beat has ``err`` set (data zero), ``evt_o`` reports it, and
  the store invalidates the slot (valid cleared, generation bumped) when the read returns; the
  holders keep their hold until they release, and their clusters end the job ``ST_KEY_ECC``.
* The injection targets the next load or zeroize write after ``arm`` rose (the first word of
  the operation): ``arm`` is masked towards the wrapper in every other cycle, and a one-shot flop
  keeps a held ``arm`` from flipping a second word. Scrub write-backs and initialization writes
  never take it.
* ``hce_scrub_ctl`` with ``INIT`` 1 writes zero to every word after reset (the store takes no
  request and no load until ``init_done_o``), then, with ``scrub_i.enable``, reads one word every
  ``interval`` cycles in free RAM cycles, writes corrected words back (a load write of the word
  in between cancels the write-back), counts an uncorrectable word on ``evt_o`` on every pass
  and leaves it in place; ``scrub_valid_o`` / ``scrub_addr_o`` follow the scrub controller's report rule (:doc:`common`, Background scrub controller): the find is
held while a job may still read the word, dropped when a job reads it (that job's record is the
one), reported when a user write replaces the word or a scrub read finds it no longer live (a zeroize or
  load of the slot); a FETCH read is the user read that drops it. The result of a scrub read
  of a slot that holds no key (valid bit at the grant) is dropped: no write-back, no event, no
  report, since a load rewrites all its words before any FETCH can read them.

Key shares (MASKED_KECCAK)
--------------------------

With the option every slot holds its key as two shares, ``K = K0 xor K1``; without it (both
shipped configurations) none of this exists, the store is the one described above, with its
size and cycles unchanged.

* RAMs: share 0 in ``u_ram`` (the RAM above), share 1 in a second ``hce_ecc_ram_1p``
  (``u_ram1``) of the same ``NUM_KEYS`` x 8 words, each word its own Hsiao (72,64) code word.
  Load and zeroize writes and FETCH reads use both RAMs in the same cycle at the same address
  ``{slot, word}``, so a load still takes its eight write cycles and a FETCH its beat per cycle.
  Each RAM has its own scrub controller (``u_scrub``, ``u_scrub1``), which both zero their RAM
  after reset in the same ``NUM_KEYS`` x 8 cycles (``init_done_o`` when both are done) and then
  scrub in their RAM's free cycles with the port priority above.
* Load input: ``load_key1_i`` (512 bits) is share 1 of the operation at the head of the
  key-load FIFO (the FIFO is widened by 512 bits in this build only). A sideband load carries
  the sideband port's second share ``key_data1_i``, a CSR load zero, a zeroize zero.
* Split at load time: the store has its own PRNG, ``u_prng`` (``hce_prng`` with 4 Trivium
  instances and 512 bits per take, the masking page's generator), seeded with 8 words from the
  entropy distribution (``hce_ent_dist``, which serves it as requester ``NUM_CORES`` after the
  cores, round robin with them), never reseeded. A load takes one fresh 512-bit value ``R`` in
  the cycle its write starts, into the share-mask register, and writes word ``w`` as
  ``K0[w] xor R[w]`` into share 0 and ``K1[w] xor R[w]`` into share 1, with the bytes at and
  above len zero in both. A CSR load (``K1 = 0``) is thereby split into two shares that are
  each uniform; a sideband load's sharing is refreshed, so the stored shares do not repeat the
  key manager's. No unit forms ``K0 xor K1`` on the load path. A load waits (pending, not yet
  written) while the PRNG has no fresh value: before its seed is in and for two cycles after a
  take; zeroizes never wait. The share-mask register is zeroed in the edge of the last write.
* Zeroize: writes zero to both shares (both RAMs, the same eight cycles).
* FETCH: the request's ``masked`` bit (the lane's job) chooses the beat. A masked job's beats
  carry share 0 in ``data`` and share 1 on ``beat_data1_o`` (the beat FIFOs have a share-1
  field in this build); an unmasked job's beats carry ``K0 xor K1`` in ``data`` and zero share
  1 (an unmasked job is not masked: its key enters state share 0 as in a build without the
  option). Share 1 is ANDed with the stream's unmasked bit before that XOR, so for a masked
  job's read the XOR's second input is zero and no gate has both shares of its word as inputs;
  the masked bit and the RAM read data are registers that change in the same edge, so a
  glitch of the AND at a change from an unmasked to a masked stream is not excluded (the
  leakage test of the masking page covers the core, not the key store). ``err`` is set when either share's word is uncorrectable; either invalidates the
  slot. A blind FETCH streams zeros in both shares.
* ECC events and scrub reports of share 1 leave on ``evt1_o``, ``scrub1_valid_o`` and
  ``scrub1_addr_o`` (the RAS collector's two key share-1 sources), with RAM id ``RAM_KEY`` and
  the word address ``NUM_KEYS x 8 + {slot, word}`` (share 1's words follow share 0's).
* Injection: ``inj_share1_i`` (``REG_INJECT`` bit 7 SHARE1) sends the ``RAM_KEY`` injection to
  share 1's RAM, else to share 0's; the next load or zeroize write takes it as above.
* Key copies of this build, besides those listed under Loads and zeroizes: share 1 in the
  sideband input register, the FIFO entry and the parked-load register (each cleared with its
  share-0 bits), the share-mask register (zeroed after the write), share 1's RAM words (cleared
  by a zeroize), the beat FIFOs' share-1 fields (zeroed as their beat is taken).

Key-load path (aclk)
--------------------

* CSR block (``hce_csr_regs``): ``KEY_DATA`` collects 16 words; ``KEY_CTRL`` with commit and
  ``KEY_ZEROIZE`` with go both fill the one staging register (a zeroize carries zero key bits
  and len and policy zero; the collected ``KEY_DATA`` words stay for a later commit). While the
  staging register holds an operation not yet taken, writes to ``KEY_DATA``, ``KEY_CTRL`` and
  ``KEY_ZEROIZE`` wait (their write response is delayed). A commit or go naming a slot at or
  above ``NUM_KEYS`` stages nothing and answers SLVERR. ``KEY_DATA`` words are cleared when a
  load is taken.
* ``hce_key_load_arb``: the sideband port enters a one-entry input register (``key_ready_o``
  is its empty flag, a flop: no combinational path from ``key_valid_i`` or the payload to it;
  one sideband operation per two aclk cycles). A sideband offer naming a slot at or above
  ``NUM_KEYS`` is taken and dropped before the register. Round robin between the register and
  the staging register (a stalled offer keeps its grant, so the FIFO input is stable), so
  neither source starves the other and each source's operations keep their order. The policy's
  ``sideband`` bit is set for a sideband operation and cleared for a CSR one. Refusals (register
  map page, Locks): a CSR operation offered while ``csr_lock_i`` (KEY_CSR_LOCK) is high, and a
  CSR load into a slot whose SIDEBAND_ONLY flag is set, is taken from the staging register in
  its cycle and never offered to the FIFO, with a ``refused_o`` pulse; an offer that already
  holds its grant (the FIFO stalled it) is not refused afterwards, so the FIFO input stays
  stable. The arbiter keeps the SIDEBAND_ONLY flag per slot (set by a load with policy bit 1
  from either source, cleared by a sideband load without it, kept by a zeroize, cleared by
  reset), updated as the FIFO takes the load; every operation reaches the key store through
  this FIFO in order, so the flags are the store's view. The key store itself keeps policy bit
  1 as stored policy only (it grants nothing). The register is
  zeroed in the edge the FIFO takes its operation.
* ``hce_cdc``: the key-load FIFO, ``hce_async_fifo`` of 4 entries a -> e (the smallest depth the
  cell allows) with ``CLEAR``: the write domain zeroes each entry once the synchronized read
  pointer has passed it, one entry per aclk cycle, and counts free space from that clear
  pointer.

Latency from a CSR commit's write response to ``KEY_STATUS`` on an idle store: the FIFO
crossing (2 to 3 eclk), 9 eclk in the store, then a forwarded read of ``KEY_STATUS``.

Timing
------

``make synth-key`` (Yosys for ASAP7, OpenSTA at the RVT slow corner, before placement, port
delays 20 % of the period): 58,052 cells with 11,887 flops (9,216 of them the RAM model's
words, which a unit run synthesizes as flops instead of the 128 x 72 macro; the parked-load
register and the waiting-zeroize bits are about 540 flops of the rest), worst setup slack
+1,085 ps at the 2,500 ps eclk period (worst path from ``req_i`` through the request arbiter
and the ACQUIRE check into a holder register), worst hold slack +21.8 ps (before the
non-blocking load engine: 57,460 cells, 11,347 flops, +1,082 ps). Paths:

* request: ``req_valid_i`` and ``req_i.op`` of all ports -> 4-input round robin -> select of the
  granted request -> slot decode and 16:1 metadata selects -> policy and status -> answer
  register and holder write enables.
* load write: FIFO head (flop storage, 4:1 entry select) -> 8:1 word select by the write index
  -> byte mask compare with len -> SECDED encoder -> RAM inputs.
* FETCH: stream registers -> round robin -> RAM address; RAM output decoded and registered by
  the wrapper -> byte mask -> beat FIFO.
* kills: holder registers -> 16:1 select of the pending bit -> ``key_kill_o``.
* aclk, key-load arbiter: ``key_valid_i`` and the 8-bit slot compare -> input register enable;
  ``key_ready_o`` is a flop. Input register -> 2-input round robin -> 2:1 select of the 536-bit
  payload into the FIFO's storage.
* Key beats into the cluster: the key store's beat FIFO output (4:1 entry select) ends at the
  cluster's beat buffer (``hce_cluster_key``, two entries, registered valid, data and ready);
  the padding unit's key port starts at that buffer's head register. Before the buffer, the
  worst eclk path of ``make synth`` ran from the beat FIFO's read pointer through the cluster's
  key port into the padding unit's byte counter (+90 ps).

Checker
-------

``dv/assert/hce_key_chk.sv``, bound by ``hce_key_bind.sv`` into every ``hce_key_store``: the
load port and every request port hold a stalled offer with a stable word; request ops are
defined; exactly one answer per ACQUIRE, one cycle after it; every beat port holds a stalled
beat; request grants one-hot or zero; a load or zeroize writes a slot only while it is pending
and no lane holds it; at most one RAM user per cycle; nothing taken before ``init_done_o``; a
kill only while a slot is pending. ``hce_scrub_chk`` (common bind) checks the scrub slots.

Formal proof of the key-load arbiter
------------------------------------

``dv/formal/hce_key_load_arb.sby`` (``make formal``) proves by k-induction, with both sources
free but keeping a stalled offer and the FIFO's ready free: ``sb_ready_o`` is the input
register's empty flag; an accepted sideband operation of an existing slot is in the register in
the next cycle, one of a missing slot never enters it; the register is zero while empty; the
FIFO is offered an operation exactly when the register or the CSR source has one; a stalled FIFO
offer keeps valid and payload; one source per transfer; a taken operation is the FIFO's word
with the ``sideband`` policy bit naming its source; a source that holds its offer waits for at
most one transfer of the other. The same properties, but the wait bound, are concurrent SVA in
``dv/assert/hce_key_load_arb_chk.sv`` (bound by ``hce_key_load_arb_bind.sv``) and run in every
top-level simulation.

Unit test
---------

``dv/unit/key`` (cocotb, Verilator, checkers bound, every flop and RAM word starting from a
random value, harness ``hce_key_tb.sv``): ``make -C dv/unit/key CONFIG=dc`` (4 cores, 16 keys)
or ``CONFIG=sb`` (1 core, 2 keys); top level ``make test-key.dc test-key.sb``. The model in
``key_tb.py`` is written from this page and the contract and checks in every cycle:
``slot_pending_o`` (every slot with a decoded, set-aside or written operation), ``slot_valid_o``,
every ``key_kill_o`` bit, every answer (cycle, lane, status, len, gen), every beat (order per
cluster, lane, data, nbytes, last, err), every ECC event and scrub report against the RAM words'
error state, ``load_ready_o`` in every cycle against the load engine's rules above (decode, set
aside, write order), the end of every write (never while a lane held the slot) and that a
non-FETCH request waits fewer than ``NUM_CORES`` cycles. The model takes the load engine's busy
input from the design (white-box) and checks it against its own holders and streams.

* ``test_key_basic``: loads of every slot with lengths 0, 1, 7, 8, 9, 31, 32, 33, 63, 64 and
  ACQUIRE, FETCH, RELEASE from every cluster; generations; a length above 64; the policy table
  for eight policies and 14 op/algorithm pairs; FETCH without a hold and after a RELEASE
  (zeros); loads and ACQUIREs of slots at or above ``NUM_KEYS``.
* ``test_key_zeroize``: zeroize of a free slot (9 cycles); zeroize of a slot held by every lane
  with a load of a free slot queued behind it, which is written in its 9 cycles while the
  zeroize waits (kills only for the holders, ``ST_KEY_ZEROIZED`` answers, zero FETCH,
  completion only after the last RELEASE); a load over a held slot.
* ``test_key_nonblock``: a parked load of a held slot with a zeroize and a load of another slot
  written past it (9 cycles each); a second load of the waiting slot kept at the head; the slot
  ends with the later key; zeroizes of two held slots both waiting with a load of a third slot
  past them; the parked-load register and every beat FIFO entry read zero after use
  (white-box), and hold key bytes while beats are stalled.
* ``test_key_ecc``: single-bit flip corrected on three FETCHes (one event each), double-bit flip
  (``err`` beat, slot invalid, generation bumped, the holder keeps its hold, next ACQUIRE
  ``ST_KEY_EMPTY``), one flip per held arm over three loads, every code-word bit position.
* ``test_key_scrub``: single-bit flip found once and repaired, double-bit flip reported on every
  pass, a zeroized slot's double-bit word skipped.
* ``test_key_clusters``: 40 random loads and zeroizes (random policies, lengths up to 70, some
  slots out of range) against 25 random ACQUIRE/FETCH/RELEASE rounds per cluster and lane with
  FETCHes by the wrong lane, at beat ready 100 %, 50 % and 20 %, with a reset between.
* ``test_key_reset``: reset between clock edges with holders, streams and a zeroize in flight.
* ``test_key_perf``: a 64-byte key's 8 beats in 8 consecutive cycles, the first 4 cycles after
  the FETCH; all clusters fetching at once get 8 x ``NUM_CORES`` beats in at most 8 x
  ``NUM_CORES`` + 6 cycles (measured 36 cycles for 32 beats at Datacenter-RoT).
* ``test_key_masked``: MASKED_ONLY against four policies, masked and unmasked ACQUIREs of three
  op/algorithm pairs; with MASKED=1 the unmasked ones are refused after the table, without the
  option the bit changes nothing.

``make -C dv/unit/key MASKED=1`` (top level ``make test-key.masked``, Datacenter-RoT
parameters; ``CONFIG=sb`` for Secure-boot) builds the store with MASKED_KECCAK and runs every
test above with key shares (the model's loads carry a random share 1, or zero for a CSR-style
load; the environment feeds the store's PRNG random seed words; every masked FETCH's beat
shares must XOR to the key, every unmasked FETCH's share 1 must be zero), and
``test_key_shares``: the stored shares XOR to the key, share 1 is neither zero nor the port's
share 1 (split and refreshed), bytes above len are zero in both (white-box on both RAMs);
zeroize clears both shares; SHARE1 single-bit injection corrected on three FETCHes (events on
``evt1_o`` only), double-bit (err, slot invalid); share 0 injection reports on ``evt_o`` only;
share 1's scrub repairs a single-bit word and holds a double-bit word under the report rule.

Integration
-----------

``hce_eng_top`` instantiates the store with the key-load FIFO, every cluster's key ports
(``key_req_*``, ``key_rsp_*``, ``key_beat_*``, ``key_kill_i``), the engine registers
(``KEY_STATUS``, ``KEY_PENDING``, ``key_inj_o``, ``key_inj_fired_i``, scrub control) and the RAS
event collector (``key_evt_i``, ``key_scrub_*``). Each cluster's ``hce_cluster_key`` sends
ACQUIRE at a MAC job's acceptance, FETCH per key prefix and RELEASE after the hold, passes the
beats to the padding unit and takes the kills (:doc:`cluster`). The top-level test
``test_key_load`` loads
and zeroizes over the CSRs and the sideband port (both at once), checks ``KEY_STATUS``,
``KEY_PENDING``, read-back zero and SLVERR for missing slots, and the scrub of a single- and a
double-bit flip (counter, no-job record with RAM id 3).

What was run
------------

When the key store was merged: ``make -C dv/unit/key CONFIG=dc`` and ``CONFIG=sb`` (14 tests each,
all pass; ``make test-key.dc test-key.sb``), ``make test-csr.dc test-csr.sb`` (14 each, pass),
``make test-sw`` (pass), ``make formal`` (every proof, the key-load arbiter's among them, passes),
``make elab`` (both configurations clean), ``make lint`` (clean), ``make synth-key`` (figures
under Timing), and the top-level default set of ``make -C dv/top`` on Datacenter-RoT and on
Secure-boot (31 tests each with ``test_key_load``, all pass; after the last merge of this unit,
``test_smoke``, ``test_key_load``, ``test_csr_periphery``, ``test_ras_paths`` and
``test_reliability_matrix`` were run again on both, pass). A later ``make synth`` run of the whole
block includes the key store (13,823 cells; Integration page), made before the clusters' key use
was added. Since then the clusters send key requests, and the top-level default set runs ACQUIRE,
FETCH, RELEASE and the kills on both configurations in ``test_hmac``, ``test_kmac``,
``test_mac_sessions``, ``test_key_status``, ``test_key_zeroize_race`` and ``test_key_load_mix``;
the runs listed above were made before that.

With the non-blocking load engine, the beat buffers, the sideband input register and the
clearing key-load FIFO: ``make -C dv/unit/key CONFIG=dc`` and ``CONFIG=sb`` (17 tests each,
pass), ``dv/formal/hce_key_load_arb.sby`` (pass), ``make lint``, ``make elab`` (clean),
``make synth-key`` and ``make synth-pad`` (figures above), and on Datacenter-RoT and Secure-boot
``test_smoke``, ``test_key_load``, ``test_hmac``, ``test_kmac``, ``test_mac_sessions``,
``test_key_status``, ``test_key_zeroize_race``, ``test_key_load_mix`` and the new
``test_key_hygiene`` (key bytes left in none of the registers after use; KEY_PENDING seen in
8 of 12 reads during a burst of eight loads of one slot at Datacenter-RoT); all pass. The
whole default set and ``make synth`` were not run.

With the key shares and MASKED_ONLY (MASKED_KECCAK): ``make test-key.dc`` and ``test-key.sb``
(19 tests each, pass), ``make test-key.masked`` (23 tests, pass, after the last change of
``hce_key_fetch``) and ``make -C dv/unit/key MASKED=1 CONFIG=sb`` (23 tests, pass), ``make test-cluster.masked`` (7 tests with ``test_cluster_masked_only`` and the
share-1 key writes of every masked KMAC, pass), ``make test-pad`` (8, pass), ``make
test-csr.dc`` and ``test-csr.sb`` (15 each, pass), ``make test-eng_regs.dc`` and
``test-eng_regs.sb`` (3 each, pass), ``dv/formal/hce_key_load_arb.sby``
(pass), ``make lint-verilator``, ``lint-slang``, ``lint-format`` and ``lint-sw`` (clean), and on
``datacenter_rot_masked`` ``make test-top-datacenter_rot_masked`` (8 tests, pass) and
``test_kmac``, ``test_key_load`` and ``test_key_zeroize_race`` (pass). Not run: ``make elab``, the
cluster benches ``cluster.128`` and ``cluster.64``, ``test-core``, ``test-csr.dcv``,
``test-ram``, and the top-level tests on
``datacenter_rot`` and ``secure_boot`` (both builds leave every share path out by generate
blocks; their RTL is otherwise unchanged, which no run checked).
