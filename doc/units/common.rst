Common cells and technology wrappers
====================================

The common cells (``rtl/common``) are the only place where the design crosses clock domains,
synchronizes resets, arbitrates generically, buffers in flops and protects RAMs with SECDED.
They sit on the technology wrappers (``rtl/tech``), which are behavioral generic models that
an integrator replaces with library cells and RAM macros. Every unit instantiates these cells
and never writes its own synchronizer, RAM or clock gate.

File lists: ``rtl/tech/tech.f`` and ``rtl/common/common.f`` list their files relative to their
own folder (use with ``-F``); ``hce_ecc_pkg.sv`` comes first in ``common.f``. The ECC RAM
wrappers import ``hce_pkg`` for ``hce_ecc_inj_t`` and ``hce_ecc_evt_t``, so ``rtl/pkg/pkg.f``
comes before ``common.f``.

All cells use ``clk_i`` and an active-low asynchronous reset ``rst_ni`` (per domain for the
crossings). Control state is reset; storage flops and RAMs are not. All parameters are checked
at elaboration with a generate-if and ``$error``.

Technology wrappers
-------------------

=====================  ==================================================================
Cell                   Function
=====================  ==================================================================
hce_tech_sync_cell     Two flops in series, reset to 0. Replace with the library's
                       synchronizer cell (or two flops placed together, don't-touch).
hce_tech_clkgate       Latch-based integrated clock gate: ``clk_o = clk_i & latch(en_i |
                       test_en_i)``, the latch transparent while ``clk_i`` is low.
hce_tech_ram_1p        One port (``req_i``, ``we_i``, ``addr_i``, ``wdata_i``,
                       ``rdata_o``); read data one cycle after the request, held until
                       the next read. No write mask, no reset of the contents.
hce_tech_ram_2p        One write and one read port on one clock; read data one cycle after
                       ``rd_en_i``. A read of the address written in the same cycle returns
                       the old word in the model; macros differ, so no caller relies on it.
=====================  ==================================================================

For the ASAP7 reference flow the one-port wrapper maps to the platform's fakeram macros and the
two-port wrapper to fakeregfile (1R1W); both have no write mask, which is why the wrappers have
none.

Clock-domain crossing cells
---------------------------

CDC rules of the block:

* A signal crosses only through these cells. Only single bits and Gray-coded pointers pass
  through ``hce_sync_2ff``; a multi-bit binary value crosses only in ``hce_async_fifo``
  (storage read in the destination domain after its Gray pointer arrived) or
  ``hce_req_ack_sync`` (register held stable until the acknowledge returns).
* A synchronizer input comes straight from a flop of the source domain (no logic between the
  flop and the synchronizer), so it does not glitch.
* Both sides of a crossing are reset together (the architecture holds each domain in reset
  while either reset is asserted); no crossing cell keeps state across a one-sided reset.
* The data bus of ``hce_req_ack_sync`` and the storage read mux of ``hce_async_fifo`` must be
  constrained with a max-delay of one destination clock period, not as false paths.

=====================  ==================================================================
Cell                   Function, latency
=====================  ==================================================================
hce_sync_2ff           ``#(WIDTH, RESET_VALUE)``: one ``hce_tech_sync_cell`` per bit; a bit
                       with reset value 1 is inverted around the cell. 2 destination cycles.
hce_rst_sync           ``#(N_IN)``: ``rst_no`` falls as soon as any ``arst_ni`` bit is low
                       (asynchronous assertion through the flops' reset) and rises on the
                       second ``clk_i`` edge after the last input is released.
hce_pulse_sync         Toggle flop in the source domain, ``hce_sync_2ff``, edge detect in
                       the destination: one destination pulse per source pulse, 1 source
                       cycle plus 2 to 3 destination cycles. Source pulses must be at least
                       2 destination periods plus 2 source periods apart.
hce_req_ack_sync       ``#(WIDTH)``: two-phase request/acknowledge. The source transfer
                       captures the word and toggles the request; the destination shows the
                       word while request and acknowledge differ; the destination transfer
                       toggles the acknowledge. One word in flight; 3 to 4 cycles each way.
hce_async_fifo         ``#(WIDTH, DEPTH=8)``: see below.
=====================  ==================================================================

Asynchronous FIFO
~~~~~~~~~~~~~~~~~

``DEPTH`` flop entries (a power of two, at least 4). Each side keeps a binary pointer and a
Gray pointer of ``log2(DEPTH) + 1`` bits, both registered; the Gray pointer is the only thing
synchronized (``hce_sync_2ff``). Storage flops are written in the write domain; the read side
reads the head entry through a mux (first-word fall-through). Full and empty compare the local
Gray pointer flop with the synchronizer's output flop:

* empty: read Gray pointer equals the synchronized write Gray pointer;
* full: write Gray pointer equals the synchronized read Gray pointer with its two top bits
  inverted.

So ``wr_ready_o`` and ``rd_valid_o`` are a Gray-pointer compare (a few XOR gates and a
reduction) after flops, and each side moves one word per cycle while not full / not empty. The
flags are pessimistic only by the synchronizer delay: a word written is visible 2 to 3 read
cycles later, a freed entry 2 to 3 write cycles later. With the
default ``DEPTH`` 8 the round trip is covered at any clock ratio, so the FIFO sustains one word
per cycle of the slower clock (measured at 500/400, 400/500, 1:3, 3:1 and 1:1 in the unit
test).

Single-clock cells
------------------

=====================  ==================================================================
Cell                   Function, latency
=====================  ==================================================================
hce_sync_fifo          ``#(WIDTH, DEPTH)``: flop FIFO, any ``DEPTH`` >= 1, wrap-around
                       pointers, occupancy ``count_o``. ``in_ready_o`` (not full) and
                       ``out_valid_o`` (not empty) come from flops; no path from
                       ``out_ready_i`` to ``in_ready_o``. First-word fall-through: a word
                       written into an empty FIFO is on ``out_data_o`` the next cycle. One
                       word per cycle with ``DEPTH`` >= 2 (``DEPTH`` 1: every other cycle).
hce_skid_buf           ``#(WIDTH)``: output register and skid register. ``in_ready_o`` is
                       "skid register empty" (a flop); ``out_valid_o``/``out_data_o`` are
                       flops. 1 cycle latency, one word per cycle.
hce_rr_arb             ``#(N)``: combinational grant to the first requester after the last
                       accepted grant (wrapping). The priority moves only when ``accept_i``
                       is high, so an unused grant does not cost the requester its turn. A
                       requester that keeps requesting is granted within N - 1 accepted
                       grants to others.
hce_wrr_arb            ``#(N, WEIGHT_W=8)``: the requester picked round-robin keeps the grant
                       for up to ``weight_i`` of its accepted grants (0 counts as 1); the
                       priority then continues after it. A holder that drops its request
                       loses the rest of its turn. After reset the lowest-numbered
                       requester wins the first pick. A weight lowered to or below the
                       grants already given in a turn ends the turn at the holder's next
                       accepted grant. Wait bound: (N - 1) x (2^WEIGHT_W - 1) accepted grants.
hce_credit_cnt         ``#(MAX, INIT=MAX)``: count from ``INIT``, ``take_i`` removes one,
                       ``give_i`` returns one, both together leave it. ``avail_o`` is a flop
                       (count != 0). Users take only with ``avail_o`` and give only below MAX
                       (or with a take); the bound checker enforces this.
=====================  ==================================================================

Arbiter grant index: ``gnt_idx_o`` has ``IDX_W = max(1, $clog2(N))`` bits (one bit for
``N`` = 1) and is 0 when nothing is granted.

SECDED: Hsiao code
------------------

``hce_ecc_pkg`` builds the code at elaboration; the encoder, decoder and the Python model of
the unit test follow the same definition:

* ``k`` data bits, ``r`` check bits with ``r`` the smallest value such that
  ``2^(r-1) >= k + r``. There are ``2^(r-1) - r`` odd-weight ``r``-bit values of weight 3 or
  more, so this is the smallest ``r`` for which an odd-weight-column code exists.
* The parity-check column of data bit ``i`` is the ``i``-th value in the list of odd-weight
  values of weight 3, then 5, 7, ..., each weight in increasing numeric order. The column of
  check bit ``j`` is the unit vector ``e_j``.
* The code word carries the data in bits ``[k-1:0]`` and check bit ``j`` in bit ``k + j``.

==========  ==========  ===========  ================================================
Data bits   Check bits  Code word    Used for
==========  ==========  ===========  ================================================
32          7           39           (39,32) words
39          7           46           odd width (tested)
64          8           72           64-bit words
128         9           137          128-bit words (AXI data width)
==========  ==========  ===========  ================================================

Check bit ``j`` is the parity of the data bits whose column has bit ``j`` set. On a read the
syndrome is the received check bits XOR the check bits recomputed from the received data:

* zero: no error;
* equal to the column of data bit ``i``: that bit is inverted, ``corr`` is set;
* a unit vector: a check bit is in error, the data is good, ``corr`` is set;
* anything else: ``uncorr`` is set. All columns have odd weight, so any two-bit error gives a
  nonzero even-weight syndrome, which matches no column: every double error is detected and
  never miscorrected.

``hce_secded_enc`` and ``hce_secded_dec`` (``#(DATA_W)``) are combinational; the code width is
``hce_ecc_pkg::secded_code_w(DATA_W)``. Weight-3 columns come first, which keeps the XOR trees
shallow: for 64 data bits every column has weight 3 (56 of them) or 5.

ECC RAM wrappers
----------------

``hce_ecc_ram_1p #(DATA_W, DEPTH)`` (on ``hce_tech_ram_1p``) and ``hce_ecc_ram_2p #(DATA_W,
DEPTH)`` (on ``hce_tech_ram_2p``):

* Write: the data is encoded and written in the same cycle (the encoder is in front of the
  RAM's input registers).
* Read: cycle 0 request, cycle 1 the RAM's output is decoded and corrected, and the result is
  registered: ``rd_valid_o``/``rvalid_o``, the data and ``evt_o`` are valid 2 cycles after the
  request. ``evt_o.corr`` / ``evt_o.uncorr`` are set only in the cycle of the read data they
  belong to, with ``evt_o.addr`` the read address. On ``uncorr`` the data is the received data
  and is not to be used; the unit poisons it.
* Injection (``inj_i``, ``hce_ecc_inj_t``): while ``inj_i.arm`` is high, the first write after
  it rose has code bit ``bit_a`` inverted, and also ``bit_b`` when ``dbl`` is set;
  ``inj_fired_o`` is high in that write's cycle. The injection then waits for ``arm`` to go
  low before it can fire again, so an arm held for several cycles flips one write only. A bit
  index at or above the code width flips nothing; ``dbl`` with ``bit_a == bit_b`` flips one bit.
* Elaboration checks: ``DATA_W`` within the package's range, the code word addressable by the
  8-bit injection index (code width <= 256), ``DEPTH`` >= 2 and the address within the 16-bit
  event address.
* Words must be written before they are read (the RAM has no reset); scrubbers and units
  initialize what they read.

Background scrub controller
---------------------------

``hce_scrub_ctl #(DEPTH, DATA_W, RSP_LAT=2, INIT=0, PARTS=1)`` sits beside one SECDED RAM built on
``hce_ecc_ram_1p`` or ``hce_ecc_ram_2p``, in the RAM's clock domain. The owning unit gives it
the port cycles its users leave free; the controller never stalls a user.

.. list-table::
   :header-rows: 1
   :widths: 24 8 68

   * - Port
     - Dir
     - Function
   * - ``ctrl_i``
     - in
     - ``hce_scrub_ctrl_t``: ``enable`` (off after reset in the registers), ``interval``
       (cycles between two scrub reads; 0 reads as 1)
   * - ``init_done_o``
     - out
     - 1 once the initialization sweep is written (always 1 with ``INIT`` 0)
   * - ``rd_req_o``, ``rd_addr_o``
     - out
     - a scrub read of ``rd_addr_o`` is due (from flops and ``ctrl_i.enable``)
   * - ``rd_gnt_i``
     - in
     - the owner issues it on the RAM's read port in this cycle
   * - ``rd_live_i[PARTS]``
     - in
     - with the grant: which parts of the word hold live content (a word, or a bank of a
       multi-bank word, that a user may read before it is rewritten), from the owner's
       per-slot state (table below): in the read and descriptor buffers the word's
       written-since-reset flag, so a buffer word stays live until its slot is written again
   * - ``rsp_valid_i``, ``rsp_data_i``, ``rsp_corr_i[PARTS]``, ``rsp_uncorr_i[PARTS]``
     - in
     - the RAM's read result (user or scrub), ``RSP_LAT`` cycles after the read: the
       wrapper's corrected data and ``evt_o.corr`` / ``evt_o.uncorr`` per part
   * - ``rsp_scrub_o``, ``rsp_live_o[PARTS]``
     - out
     - tag of this cycle's result: it is the scrub read granted ``RSP_LAT`` cycles ago, with
       the live parts given at its grant. The owner drops the wrapper's ``evt_o`` of a scrub
       result without a live part (else the event goes to RAS, so each is counted once) and
       keeps its user read path from taking a scrub result
   * - ``usr_rd_en_i``, ``usr_rd_addr_i``
     - in
     - every user read of the RAM in its grant cycle (a job's read), to drop a held
       uncorrectable find that the job's own completion reports
   * - ``usr_wr_en_i``, ``usr_wr_addr_i``
     - in
     - every user write of the RAM, to cancel stale write-backs and to report a held find
   * - ``wb_req_o``, ``wb_addr_o``, ``wb_data_o``
     - out
     - write-back (or initialization write) offer (from flops)
   * - ``wb_gnt_i``
     - in
     - the owner writes it on the RAM's write port in this cycle
   * - ``fixed_o``
     - out
     - pulse: a corrected word was written back
   * - ``uncorr_o``, ``uncorr_addr_o``
     - out
     - pulse: report of an uncorrectable word at ``uncorr_addr_o`` that no job reads (the
       owner turns it into a no-job error-log record); the word is left as it is

Function:

* The controller walks the addresses 0 to ``DEPTH - 1`` in order and wraps. While ``enable`` is
  set it offers a read; after a grant the next offer comes ``interval`` cycles later (interval
  1: a read every cycle). A read offer is held with its address until it is granted or
  ``enable`` drops; the walk resumes where it stopped.
* The live parts given at the grant travel with the read (one flop per part and stage); the
  owner keeps only the per-word or per-slot state that says what is live (slot valid bits of
  the context and key stores, written-since-reset bits of the read reorder buffer and the
  descriptor buffer banks, the node stack's allocated slots of an open job), not a copy of the
  read pipeline. A result is judged on its live parts only: ``corr`` and ``uncorr`` of a part
  without live content are ignored, so such a word is neither written back nor reported.
* A result with ``corr`` in a live part (and none with ``uncorr``) is queued for write-back with its corrected data. A user write to that
  address in any cycle from the scrub read's grant up to the write-back cancels it (the user's
  word is newer). The queue has ``RSP_LAT + 1`` entries and a read is offered only while an
  entry is free for every read in flight, so the queue never overflows and, with the write port
  free, reads go out every cycle. The write-back offer is the oldest live entry, held stable
  until granted or cancelled.
* A result with ``uncorr`` in a live part is a find; nothing is written, so the word's next
  user sees the error. Each uncorrectable word gives one error-log record (registers page,
  Error log): the record of the job that reads it, or, if no job reads it, the controller's
  report. The controller holds one find (address and a valid flag) and applies, in each cycle:

  - a find of the held word (held at the scrub read's grant) changes nothing;
  - a find of a word that a user read after the scrub read and before any write of it is
    dropped (that user's job ends with the RAM's ECC status, and its record is the one);
  - a find of a word that a user wrote while the scrub read was in flight is reported at once
    (the content it judged is gone, so no job can read it);
  - any other find is held if no find is held (or the held find leaves in the same cycle);
    else it is left: the word stays in error, and a later pass finds it again;
  - the held find is dropped when a user reads its word, and reported when a user writes its
    word or a scrub read of its word sees no live part (the content ended without a read: a
    slot invalidated, a node-stack entry freed; no job can read it);
  - a user read whose result has an uncorrectable part, of a word not written since that
    read, makes the word job-seen (one register, the last such word; it also drops a held
    find of it): a scrub find of the job-seen word is neither held nor reported (its job's
    record has reported it), and a user write of it or a scrub read of it without a live part
    clears the register. This covers the owners whose live input stays set after a job's read
    (the read buffer and descriptor buffer keep a word live once written).

  A report pulses ``uncorr_o`` one cycle after its cause; a second report of the same cycle
  (the held find's and a written find's) follows one cycle later. A report is waiting only
  while no find is held, so there are never more than two. A user read beside a user write of
  the same address sees the old word (the read wins).
* Limits of the rule: a held find whose word stays live and is never read or written is never
  reported (it is counted on every pass in the RAM's uncorrectable counter, which also counts
  the job's read); a second uncorrectable word found while one is held waits for a pass after
  the held find leaves, and if it is rewritten, or its slot invalidated, zeroized or freed,
  before that it gives no record (only the counter's events); only the last job-seen word is remembered, so when jobs read two
  uncorrectable words of one RAM that stay live, a scrub pass can hold the first again and
  report it at its rewrite (a second record for it).
* ``INIT`` = 1: after reset the controller first writes zero (a valid code word) to every
  address through the write-back slot, in order, one per granted cycle, and raises
  ``init_done_o`` after the last. The owner holds its users off until then (a user write during
  the sweep could be overwritten). With ``INIT`` = 0 the owner makes sure every word is written
  before scrubbing is enabled, because the RAM has no reset.

Owner rules (checked by ``hce_scrub_chk``): grant a scrub read only in a cycle in which no user
read uses the read port and no user write writes ``rd_addr_o``; grant a write-back only in a
cycle with no user write and no user read of ``wb_addr_o`` (the wrappers forbid a read and a
write of one address in one cycle); a RAM result on ``rsp_valid_i`` ``RSP_LAT`` cycles after
every grant; ``rd_live_i`` valid in the grant cycle; ``usr_rd_en_i`` for every user read
of the RAM and never in a scrub read's grant cycle (one read port); a user read of an
uncorrectable word ends that word's content (the job ends with the RAM's ECC status and the
slot is invalidated or freed, or the job-seen register covers the word).

Owners and their live-content input:

.. list-table::
   :header-rows: 1

   * - Owner
     - ``PARTS``
     - ``rd_live_i``
   * - read reorder buffer (``hce_rdma``)
     - 1
     - the word was written since reset
   * - descriptor buffer (``hce_qm_desc_buf``)
     - 8 (beats)
     - each beat bank's word was written since reset
   * - context store (``hce_ctx_store``)
     - 1
     - the slot's valid bit
   * - key store (``hce_key_store``)
     - 1
     - the slot's valid bit
   * - node stack (``hce_cts_tree_stack``)
     - 1
     - the slot is allocated by the open TREE job (``slot_live_i``: not free, job open), so
       free entries, and every entry once a job was killed, are skipped

While a write-back of address A is queued, at most ``RSP_LAT`` further addresses are read,
so a scrub read never meets the write-back of its own address (``DEPTH`` > ``RSP_LAT`` is
checked at elaboration).

Cost: ``RSP_LAT + 1`` write-back entries of ``DATA_W`` + address bits, ``RSP_LAT`` in-flight
address stages, one address comparator per entry and stage against the user write address;
for the report rule the held-find and job-seen registers (address and valid flag each),
``RSP_LAT`` user-read address stages with their stale flags, a second report register, and
address comparators of the held, job-seen and in-flight addresses against the user read and
write addresses. All
outputs come from flops (``rd_req_o`` also from ``ctrl_i.enable``, a register bit); every
other path from an input ends in a flop.

Assertions and bind file
------------------------

Generic checkers in ``dv/assert`` (concurrent SVA, no sequence operators ``or``, ``within`` or
``[->N]``), all disabled in reset:

=================  ======================================================================
Checker            Properties
=================  ======================================================================
hce_hs_chk         A stalled offer (valid, not ready) keeps valid high and the payload
                   stable in the next cycle.
hce_fifo_chk       No push while full, no pop while empty. With ``MODEL`` = 1 (both sides in
                   one clock): occupancy model within 0..DEPTH, no pop of a word never
                   pushed, full and empty exact.
hce_credit_chk     Count within 0..MAX, no take at 0, no give at MAX without a take, count
                   moves by give - take.
hce_onehot_chk     One-hot while ``en_i``, zero or one-hot otherwise.
hce_arb_chk        Grant only to requesters, a grant whenever something requests, bounded
                   wait (accepted grants to others while a requester keeps requesting).
hce_scrub_chk      Grants only to offers; the owner rules above; a RAM result
                   ``RSP_LAT`` cycles after each read grant, tagged ``rsp_scrub_o`` then
                   with the grant's live parts on ``rsp_live_o``; offers held until
                   granted (or disabled, or cancelled by a user write); addresses below
                   ``DEPTH``; no scrub read before ``init_done_o``; ``fixed_o`` only after
                   a write-back, ``uncorr_o`` only after a report, a find held or reported
                   only for a live part in error, no write-back queued without a corrected
                   live part; no user read beside a scrub read; never three reports due.
=================  ======================================================================

``hce_common_bind.sv`` binds them into every instance of the common cells: FIFO checks and
handshake checks on both sides of ``hce_sync_fifo`` and ``hce_async_fifo`` (one checker per
clock domain), handshake checks on both sides of ``hce_skid_buf`` and ``hce_req_ack_sync``,
``hce_credit_chk`` on ``hce_credit_cnt``, one-hot and fairness checks on both arbiters, and
``hce_scrub_chk`` on ``hce_scrub_ctl``.
The input-side handshake checks also check the units that drive the cells. Compile with
``-F dv/assert/assert.f`` and Verilator ``--assert``.

Formal proofs
-------------

``dv/formal`` holds one SymbiYosys job per block, each on a small wrapper with immediate
assertions, and ``run.sh``, which runs them all and fails unless every job ends in PASS. Inputs
are free; the first cycle is in reset and reset may come again at any time. All six are
unbounded proofs by k-induction (``mode prove``). The wrappers' invariants on internal state
(pointers, masks, turn state, storage) make the properties inductive.

==============  ========================================================================
Block           Properties proved
==============  ========================================================================
hce_rr_arb      (N 5) grant zero or one-hot, only to requesters, present whenever
                something requests, index matches the grant, wait <= N - 1 accepted grants.
hce_wrr_arb     (N 4, WEIGHT_W 2) the same, with wait <= (N - 1) x 3 accepted grants.
hce_qm_arb      (N 3, WEIGHT_W 2; the queue manager's launch arbiter) grant zero or one-hot,
                only to requesters, present whenever something requests (work
                conservation), index matches, a requester with credit wins over every
                requester without, credit flags equal to (credit != 0); the wait bound
                is checked in simulation only (``hce_arb_chk`` on the request port).
hce_sync_fifo   (DEPTH 3, WIDTH 2) count within 0..DEPTH and equal to the occupancy model,
                ``in_ready_o`` = not full, ``out_valid_o`` = not empty, a stalled output
                held, and order and integrity of a freely chosen word.
hce_credit_cnt  (MAX 5, INIT 3) count within 0..MAX, equal to a model from INIT moving by
                give - take, ``avail_o`` = (count != 0).
hce_scrub_ctl   (DEPTH 4, DATA_W 2, RSP_LAT 2, INIT 1) with a model of the whole RAM, free
                user writes, scrub results carrying the word read and free corr / uncorr
                flags, and the owner rules assumed: every write-back after the
                initialization writes exactly the word the RAM holds (never stale data);
                the initialization writes zero in address order with no scrub read; the
                write-back queue never overflows; a free live bit given with each grant
                comes out with its result, and a result that was not live queues no
                write-back and is neither held nor reported; a waiting report only
                while no find is held, never three reports due, the held address in
                range, the held and job-seen addresses in range (free user reads with
                free result flags, never beside a scrub grant).
==============  ========================================================================

``hce_key_load_arb`` (CSR block) has its proof beside these (``hce_key_load_arb.sby``; Key
store page).

Each of these properties, except the data order and integrity of the FIFO and the
write-back data of the scrub controller, is also written as concurrent SVA in the bound
checkers above and runs in every Verilator simulation. Those data properties are checked in
simulation by the unit tests' scoreboards and RAM models.

Unit tests
----------

``dv/unit/async_fifo``, ``dv/unit/secded`` and ``dv/unit/common_cells`` are cocotb tests on
Verilator with ``--assert`` and the bound checkers compiled in. Each Makefile takes
``BUILD_DIR`` (default under ``build/test``).

* async_fifo: clock ratios 500/400 MHz, 400/500 MHz, 1:3, 3:1 and 1:1 with an odd phase offset;
  random stalls on both sides with an order and data scoreboard; both resets asserted
  asynchronously under traffic, then clean operation; with no stalls, the words read per
  slower-clock cycle over a 400-word window (at least one per cycle less one); a watchdog.
* secded: both wrappers at ``DATA_W`` 64, 128 and 39. Expected code words, corrections and
  flags come from a Python model of the Hsiao code written from its definition. The stored
  code word of every write is compared with the model; every single-bit position of the code
  word is injected and must be corrected and counted through ``evt_o.corr``; every pair of
  positions on one word and 24 x 32 sampled pairs on other words must be flagged through
  ``evt_o.uncorr``; read latency, ``evt_o.addr`` and the injection handshake are checked.
* common_cells: sync FIFO (``DEPTH`` 5) against an occupancy model with reset under traffic
  and full throughput; skid buffer with stalls and full throughput; round-robin and weighted
  round-robin arbiters against models written from the rules above, with equal and weighted
  shares; credit counter reaching both bounds; pulse synchronizer (pulse count, width and
  latency); request/acknowledge synchronizer (order, one word in flight); reset synchronizer
  (immediate assertion, release on the second edge) and ``hce_sync_2ff`` reset value and delay.
* common_cells, ``test_scrub_ctl``: ``hce_scrub_ctl`` (``DEPTH`` 16, ``INIT`` 1) beside an
  ``hce_ecc_ram_2p`` with the owner's slot logic in the harness. A model of the RAM (data and
  error state of every word, from each write and the injection that fired on it) checks every
  user and scrub read (data, ``corr``, ``uncorr``, address), every write-back (only to a word
  that holds a single-bit error, with its correct data, so never stale), ``fixed_o`` and
  ``uncorr_o``. Tests: the initialization sweep; the read rate at intervals 0, 1, 2 and 5 and
  the address order; no scrub read while user reads take every cycle; repair of injected
  single-bit errors and no report of two live, unread double-bit words (one held, one left);
  the report rule case by case (held then written, held then read, held then dead, one
  left while another is held and held on the next pass, a user read at 1 and 2 cycles into
  the scrub read's flight, a write in flight beside the held find's write report: two reports
  in order); the model of the rule above checks every ``uncorr_o`` and the held find, and each
  word content gives at most one record (never a report and a user read of it) where a job's
  read ends the content; a second random run keeps contents live after a job's read (the
  job-seen register at work, every report still the model's); a user write to
  the word at every distance 0 to 6 cycles after its scrub read cancels the write-back; 6000
  cycles of random user reads, writes and injections with random intervals (a user read of a
  double-bit word ends its content, as an owner does), then a full pass that leaves no
  single-bit error.
