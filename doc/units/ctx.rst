Context store (hce_ctx_store)
=============================

The context store (eclk) keeps the saved contexts of sessions (state, 128-bit byte count,
partial-block words, squeeze state and the metadata word) for ``NUM_CONTEXTS`` slots in one
SECDED-protected 1R1W RAM shared by all ``NUM_CORES`` clusters. Each cluster saves and restores
its context one 64-bit word per request over its own port; the store arbitrates the ports word
by word, keeps a valid bit per slot in flops, reports every invalidation to the dispatcher and
scrubs the RAM in the cycles the clusters leave free. The contract with the clusters and the
rest of the engine is in :doc:`../interfaces` (section "Engine channels for pairing, retry,
sessions and the RAS paths"); the slot layout (``CTX_W_*``) and the request and response words
are in ``hce_pkg``.

Parameters: ``NUM_CORES`` (1 to 4) and ``NUM_CONTEXTS`` (1 to 64), both checked at
elaboration. Datacenter-RoT: 4 and 64 (RAM of 4096 words); Secure-boot: 1 and 4 (256 words).

Files
-----

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``hce_ctx_store``
     - top level: RAM-cycle stage, bypass, RAM port muxes, RAM (``hce_ecc_ram_2p``), scrub
       controller (``hce_scrub_ctl``), read tags, responses
   * - ``hce_ctx_arb``
     - request decode, one round-robin arbiter per RAM port, ready, RAM-cycle registers
   * - ``hce_ctx_valid``
     - slot valid bits, invalidation pending bits and their reports

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Function
   * - ``clk_i``, ``rst_ni``
     - in
     - eclk and its asynchronous reset (active low)
   * - ``req_valid_i[NUM_CORES-1:0]``, ``req_ready_o[...]``, ``req_i[...]``
     - in/out/in
     - per cluster: request (``hce_ctx_req_t``: op, slot, widx, set_valid, wdata),
       valid/ready
   * - ``rsp_valid_o[NUM_CORES-1:0]``, ``rsp_o[...]``
     - out
     - per cluster: READ response (``hce_ctx_rsp_t``: rdata, slot_valid, corr, uncorr), no
       ready, one per READ, in request order
   * - ``slot_valid_o[NUM_CONTEXTS-1:0]``
     - out
     - valid bit of every slot (``REG_CTX_VALID_*``)
   * - ``inval_valid_o``, ``inval_slot_o[CTX_SLOT_W-1:0]``
     - out
     - one-cycle report of an invalidation of the slot (to the dispatcher, which drops the
       slot's residency)
   * - ``csr_inval_valid_i``, ``csr_inval_slot_i[CTX_SLOT_W-1:0]``
     - in
     - pulse from the engine registers (``REG_CTX_INVALIDATE``); a slot at or above
       ``NUM_CONTEXTS`` is ignored
   * - ``init_done_o``
     - out
     - every slot has been zeroed since reset (the sweep has ended); requests are taken
       from the first cycle after reset regardless
   * - ``inj_i``, ``inj_fired_o``
     - in/out
     - ``hce_ecc_inj_t`` of ``RAM_CTX``; fired pulse in the RAM cycle of the cluster WRITE that
       took it
   * - ``scrub_i``
     - in
     - ``hce_scrub_ctrl_t`` (enable, interval), engine copy of ``REG_SCRUB_CTRL``
   * - ``scrub_uncorr_o``, ``scrub_uncorr_addr_o[15:0]``
     - out
     - pulse: report of an uncorrectable word that no job read, at this RAM word address (the
       scrub controller's report rule, :doc:`common`; to the RAS
       event collector, ``ctx_scrub_valid_i`` / ``ctx_scrub_addr_i``, for a no-job error-log
       record); one cycle after the scrub read's ``evt_o``
   * - ``evt_o``
     - out
     - ``hce_ecc_evt_t`` of every RAM read with a corrected or uncorrectable word, user or
       scrub, with the RAM word address ``{slot, widx}``

Requests
--------

* ``CTX_OP_READ``: read word ``widx`` of ``slot``; one response.
* ``CTX_OP_WRITE``: write ``wdata`` to word ``widx``; with ``set_valid`` the slot is valid from
  this write on (a save writes its words and last ``CTX_W_META`` with ``set_valid``).
* ``CTX_OP_INVAL``: the slot becomes invalid; no RAM cycle, taken in any cycle.
* A slot at or above ``NUM_CONTEXTS`` reaches no word of another slot: a READ of it is
  answered with zero data and ``slot_valid`` 0 without a RAM access, a WRITE or INVAL of it is
  dropped. The op value 3 is taken and dropped. The checker flags both as requester errors.

Arbitration and word rate
-------------------------

Reads go to the RAM's read port and writes to its write port, each through its own
round-robin arbiter (``hce_rr_arb``) over the ports that offer that kind of request, one word
per grant. So a save and a restore run at the same time at full rate, and no cluster waits for
another cluster's whole transfer. ``req_ready_o[c]`` is the grant of port c's op in the cycle
(INVAL: always), combinational from ``req_valid_i`` and ``req_i.op`` of all ports through a
``NUM_CORES``-input arbiter; a request taken is never held back afterwards.

Rates (measured by ``test_ctx_perf`` in both configurations):

* each RAM port moves one word per cycle (3.2 GB/s at 400 MHz);
* a cluster alone on a port: one word per cycle, so a 49-word save (words 1 to 48 and META)
  takes 49 cycles and a restore 49 cycles plus the 3-cycle response latency;
* worst case, all ``NUM_CORES`` clusters on one port: each gets one word every
  ``NUM_CORES`` cycles (4 cores: 0.25 words per cycle, a save in 196 cycles); a request waits
  at most ``NUM_CORES - 1`` cycles for its grant;
* the scrub takes only cycles in which no user request uses the port, so these rates hold with
  the scrub enabled at interval 1.

Ordering
--------

A request taken in cycle t (valid and ready) has its RAM cycle in t + 1 for both ports: the
arbiters register the granted request, and the RAM's address, data and enables come from those
registers. A WRITE taken in cycle t is written in t + 1 and is seen by a READ whose RAM cycle is
t + 2 or later, that is by every READ taken after t. A READ and a WRITE of the same word taken
in the same cycle (from two ports) would read and write one RAM address in one cycle, which the
wrapper forbids; the store compares the two addresses in the RAM cycle and answers the READ with
the written word instead of reading the RAM (bypass, no ECC flags). So a READ sees every WRITE
taken in its own cycle or earlier. Responses come from one fixed pipeline, so they are in
request order per port and across ports.

Latency: READ taken in t, RAM read in t + 1, decode in t + 2, ``rsp_valid_o`` in t + 3. The
response word is the wrapper's output register through one 2:1 mux (bypass), the same word on
all ports; only ``rsp_valid_o`` is per port.

Slot valid bits and invalidation reports
----------------------------------------

One flop per slot (``hce_ctx_valid``). In each cycle:

* a set_valid WRITE in its RAM cycle (t + 1) sets its slot;
* clears: every INVAL in its RAM cycle (t + 1), a register invalidation in the cycle it is
  driven, and a user READ whose word is uncorrectable in its response cycle (t + 3);
* a clear wins over a set of the same slot in the same cycle (an INVAL or register
  invalidation that meets the last word of a save leaves the slot invalid and is reported).

``slot_valid_o`` shows the result one cycle later. A READ's ``slot_valid`` is the slot's bit
after the updates of the READ's RAM cycle (a set_valid WRITE taken in the same cycle counts).

Every clear also sets the slot's pending bit (``NUM_CONTEXTS`` flops); a round-robin pick
(``hce_rr_arb`` over the pending bits) reports one pending slot per cycle on ``inval_valid_o``
/ ``inval_slot_o`` from a register, at the earliest 2 cycles after the clear. Any number of
invalidations in one cycle (one INVAL per port, the register, an uncorrectable READ) are
therefore all reported, one per cycle, none lost; a second invalidation of a slot whose report
is still pending is merged with it (one report after both), and one that arrives in the cycle
the slot is being picked gets its own report. Worst-case delay of a report: ``NUM_CONTEXTS`` +
1 cycles. Every invalidation request is reported, also one of a slot that is already invalid.

ECC and injection
-----------------

The RAM is an ``hce_ecc_ram_2p`` of ``NUM_CONTEXTS`` x 64 words of 64 bits (Hsiao (72,64)),
address ``{slot, widx}`` (a concatenation, no multiply). Its ``evt_o`` is the store's
``evt_o``: one event per RAM read with a corrected (``corr``) or uncorrectable (``uncorr``)
word, for user and scrub reads alike, with the RAM word address; so each event is counted
once by the RAS event collector. A READ response carries the same ``corr`` / ``uncorr``. On
``uncorr`` the store invalidates the slot (see above) and the cluster ends the job
``ST_CTX_ECC``.

The injection ``inj_i`` targets the next cluster WRITE after ``arm`` rose: the store masks
``arm`` towards the wrapper in cycles in which the RAM write is a scrub write-back or an
sweep write, and a local one-shot flop (set by ``inj_fired_o``, cleared when ``arm``
drops) keeps a held ``arm`` from flipping a second word. ``inj_fired_o`` is high in the RAM
cycle of that WRITE (one cycle after it was taken); the engine registers clear ``arm`` on it.

Sweep after reset and scrub
---------------------------

``hce_ctx_sweep`` zeroes the RAM after reset slot by slot, beside the traffic, and the store
takes requests from the first cycle after reset:

* Every slot starts not clean. The sweep writes zero to the 64 words of one slot in cycles
  without a cluster WRITE in the RAM cycle (the write port is the only resource it takes), then
  marks the slot clean and takes the next: the lowest slot that a cluster WRITE is waiting for,
  else the lowest slot not yet clean. In an idle store it ends after ``NUM_CONTEXTS`` x 64
  cycles (4096 in Datacenter-RoT, 256 in Secure-boot), when ``init_done_o`` rises.
* A cluster WRITE is granted only for a clean slot, so a save never shares a slot with words
  from before the reset; the first WRITE of a slot not yet clean waits for the rest of the slot
  being swept, the slots other clusters' WRITEs wait for at a lower index, and its own 64
  words: at most (``NUM_CORES`` + 1) x 64 write-port cycles free of cluster WRITEs
  (``test_ctx_early`` measured 437 cycles with four ports each saving while the others wrote).
* A READ of a slot not yet clean is answered with zero data and ``slot_valid`` 0 without a RAM
  access (the slot was never saved since the reset, so it is not valid), with no ECC event.
  So no word is read before it was written, unused words (49 to 63 of every slot) included, and
  neither a restore of an empty slot nor the scrub (a slot not clean is not valid) meets random
  RAM contents. The sweep never writes a clean slot and a cluster WRITE never names a slot not
  yet clean, so neither meets a RAM READ of the word it writes; a scrub read is not granted on
  the word being swept.

``hce_scrub_ctl`` (see :doc:`common`) with ``DEPTH`` = ``NUM_CONTEXTS`` x 64, ``RSP_LAT`` 2 and
``INIT`` 0:

* With ``scrub_i.enable`` it reads one word every ``interval`` cycles in a cycle without a
  user READ in the RAM cycle and not of the word being written; a corrected word is written
  back in a cycle without a user WRITE and not of the word being read by a user; a user WRITE
  of the word between the scrub read and its write-back cancels the write-back.
* An uncorrectable word found by the scrub is counted (``evt_o``) on every pass and left in
  place; ``scrub_uncorr_o`` (a no-job error-log record) follows the scrub controller's report rule (:doc:`common`, Background scrub controller): the find is
held while a job may still read the word, dropped when a job reads it (that job's record is the
one), reported when a user write replaces the word or a scrub read finds it no longer live (the slot invalidated by software or by
  another restore's error). The store gives the controller every user READ of the RAM
  (``usr_rd_en_i``, the RAM read of a cluster request). It does
  not invalidate the slot, because the word may be one that the slot's algorithm never uses
  (a SHA-256 context uses words 3 to 10 of the state area) and would then invalidate every
  later save of the slot. A restore that reads the word reports it and invalidates the slot.
  Such a word is counted again on every scrub pass while its slot is valid; its find stays
  held (no second report) until a save overwrites it, a restore reads it, or the slot is
  invalidated.
* The result of a scrub read of a slot that is not valid (its valid bit at the scrub grant,
  carried with the read) is dropped: no write-back, no ``evt_o``, no ``scrub_uncorr_o``. Such
  words have no user until a save rewrites them, so an uncorrectable word left in a slot that a
  restore invalidated (ST_CTX_ECC) is reported once, by that restore, and not on every pass.
* A full pass takes ``interval`` x ``NUM_CONTEXTS`` x 64 cycles when the ports are idle.

Timing
------

Paths at eclk 400 MHz (there is no synthesis target for the store alone; the ``make synth`` run
of the whole block on the Integration page, made before the clusters gained the chain and tree
sequencers and the key use, includes it with 6,685 cells and names none of its paths as a
worst path):

* ready: ``req_valid_i`` and ``req_i.op`` of all ports -> op decode -> 4-input round-robin
  arbiter -> ``req_ready_o`` and the one-hot select of the granted word into the RAM-cycle
  registers (an AND-OR of at most 4 words). The requester's flops drive ``req_valid_i``; the
  requester must not make ``req_valid_i`` depend on ``req_ready_o``.
* RAM cycle: registered addresses -> 12-bit compares (bypass, scrub slot gates) -> 2:1 address
  and data muxes -> SECDED encoder -> RAM inputs; the RAM output is decoded in the next cycle
  and registered by the wrapper.
* valid bits: up to ``NUM_CORES`` + 2 slot decodes -> set/clear -> valid flops, and a 64:1
  select of the updated bits for the READ's ``slot_valid`` into a flop.
* reports: 64-input round-robin pick over the pending flops -> report registers.
* response: wrapper output register -> 2:1 bypass mux -> ``rsp_o``.

Checker
-------

``dv/assert/hce_ctx_chk.sv``, bound by ``hce_ctx_bind.sv`` into every ``hce_ctx_store``:
per port a stalled request is held with a stable word (``hce_hs_chk``), ops are defined and
slots exist, exactly one response per READ taken, 3 cycles after it (so the response count
equals the READs taken); a WRITE taken only for a clean slot, and ``init_done_o`` only with
every slot clean; read and write grants
one-hot or zero; never a RAM read and write of one address in one cycle; reports name an
existing slot. ``hce_scrub_chk`` (common bind) checks the store's scrub slot grants.

Unit test
---------

``dv/unit/ctx`` (cocotb, Verilator, checkers bound, every flop and RAM word starting from a
random value): ``make -C dv/unit/ctx CONFIG=dc`` (4 cores, 64 contexts) or ``CONFIG=sb`` (1
core, 4 contexts); top level ``make test-ctx.dc test-ctx.sb``. The model in ``ctx_tb.py`` is
written from this page and the interface contract: RAM words with their error state, slot valid
bits with the update cycles above, expected responses (data, order, latency, slot_valid, corr,
uncorr), ``slot_valid_o`` every cycle, every ECC event, and every report (each must cover an
invalidation at least 2 cycles old, none may stay unreported past ``NUM_CONTEXTS`` + 1
cycles). Every request must be taken within ``NUM_CORES`` - 1 cycles, but a WRITE before
``init_done_o``, which may wait for the sweep (bounded by 2 x (``NUM_CORES`` + 1) x 64 cycles
in the model).

* ``test_ctx_basic``: initialization length, all words zero and slots invalid after it, save
  and restore from every port; READs one cycle before, in the same cycle as and one cycle after
  a WRITE of the word from another port; set_valid WRITE and READ of META in one cycle.
* ``test_ctx_perf``: the rates above.
* ``test_ctx_random``: random concurrent saves, restores, single READs and WRITEs, INVALs and
  register invalidations on three slots from every port with random gaps, single- and
  double-bit injections; once with the scrub off, once with it on at random intervals.
* ``test_ctx_ecc``: single-bit error corrected and counted per READ, double-bit error
  uncorrectable with the slot invalidated and reported, one injection per arm, every code bit.
* ``test_ctx_scrub``: in an idle store a single-bit error is found once over two passes and
  repaired, a double-bit error counted on each pass (``evt_o``) and held without a report (the
  report rule's model of ``dv/model/hce_scrub_rule.py`` checks ``scrub_uncorr_o``
  in every cycle of every test) and left, the slot kept valid until a restore reads the word;
  the pass time at interval 4; the scrub under heavy traffic on the words it is reaching
  (write-backs cancelled by user writes, user reads next to write-backs); an arm held through
  the initialization and a scrub write-back flips nothing until the next cluster WRITE.
* ``test_ctx_inval``: INVAL from every port, a register invalidation and an uncorrectable READ
  in one cycle; every slot invalidated on consecutive cycles; a flood from every port and the
  register that leaves all slots pending at once; repeated invalidations; slots
  that do not exist; set and clear of one slot in one cycle.
* ``test_ctx_reset``: reset between clock edges under traffic with the scrub running, then
  initialization again and clean traffic.
* ``test_ctx_early``: from the first cycle after reset every port restores a slot not yet swept
  (zero, ``slot_valid`` 0, no event) and saves one of the last slots; the saves complete long
  before the sweep ends (INFO: 612 cycles for the four saves, longest WRITE wait 437 cycles at
  Datacenter-RoT), read back, and after the sweep every other slot reads zero.

Integration: ``hce_eng_top`` instantiates the store with the engine registers' injection,
scrub control and invalidation and the RAS event collector's event and scrub-report inputs
connected; every cluster's ``ctx_req_*`` and ``ctx_rsp_*`` ports are connected to the store's
request and response port of its core, the invalidation reports go to the dispatcher's
residency (``ctx_inval_*_i``), and ``init_done_o`` is open. ``test_ctx_early`` (top level)
resets both domains and saves one session per core at once: its first save completes before
the sweep ends. At the top level the sessions,
context-residency and context-ECC tests and the CHAIN and TREE midstate restores use these
ports.
