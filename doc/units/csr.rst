CSR block (hce_csr) and RAS registers (hce_ras)
===============================================

The CSR block (aclk) is the AXI4-Lite 32-bit subordinate of the engine. It holds the global,
per-queue, interrupt, RAS and key-load registers, drives the queue manager's configuration and
commands, and carries engine-domain registers over the CSR crossing. The register map is in
:doc:`../registers`.

The per-queue multi-bit ports (``qcfg_o``, ``sq_head_i``, ``inflight_i``, ``cq_tail_i``) are
unpacked arrays of queues (``[NUM_QUEUES]``), matching the queue manager and the completion
writer; per-queue single-bit ports are packed vectors.

Files
-----

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``hce_csr``
     - top level: front end, register file and RAS block; response selection (SLVERR for
       unmapped offsets and for writes to read-only registers); parameter checks
   * - ``hce_csr_axil``
     - AXI4-Lite front end: skid buffers on AW, W and AR, B and R registers, forwarding over
       ``csr_req`` / ``csr_rsp``
   * - ``hce_csr_regs``
     - global, per-queue, interrupt and key-load registers; queue-manager outputs and pulses
   * - ``hce_ras`` (``rtl/ras``)
     - error log, ECC event counters, injection and scrub registers; instantiated inside
       ``hce_csr``

Front end
---------

AW, W and AR each enter an ``hce_skid_buf`` (registered ready, no path from B/R ready to the
AXI ready outputs). A write executes when the heads of AW and W are both present and the B
register is free (or is being taken); a read executes when the R register is free. Local
registers answer in that cycle (register port: combinational decode and read mux from flops,
registered into R/B), so a local access answers 2 cycles after its handshake and the block
sustains one read and one write per cycle on independent paths.

Forwarded offsets (``0x544``-``0x58B`` and ``>= 0x800``) go out on ``csr_req`` (registered valid
and payload: address, direction, data, strobes). One request is outstanding at a time; when both
paths have one, they alternate. The path that owns the request waits for ``csr_rsp``
(``csr_rsp_ready_o`` high while its B or R register is free) and answers with the response's
data and SLVERR when ``error`` is set. The other path keeps serving local registers.

A write the register file cannot take now (``KEY_DATA`` or ``KEY_CTRL`` while a key is offered
on ``key_load_o``) is held at the head of the write path until it can be applied; AXI4-Lite
writes complete in order, so later writes wait behind it.

Registers held on both sides (``INJECT``, ``INJECT_BITS``, ``SCRUB_CTRL``): a write goes out on
``csr_req`` like a forwarded write; in the cycle its response is taken the write is also offered
on the register port (``reg_wr_valid_o``) and the B register loads SLVERR if either the engine
response or the local decode says so. A read of ``INJECT`` is forwarded while the RAS block's
``inj_eng_o`` is high (the local copy names an engine RAM), else local.

Engine-domain reset. The front end (skid buffers, B and R registers, forwarding state) is reset
by ``port_rst_ni`` (``aresetn`` only); the register file and the RAS block by ``rst_ni``
(either reset). The front end never samples ``rst_ni``'s asynchronous edge. ``hce_reset``
asserts the aclk-domain reset just after the aclk edge at which the AXI4 port guard's
acknowledge flop rises (``rst_ack_i``, ``port_ack_o`` of ``hce_bus_dma``), so the cut window
opens with ``rst_ack_i`` itself, a synchronous signal: from that edge on no front-end register
takes a value from the register file, the RAS block or the crossing. ``rst_ni`` is observed only
through the two-flop synchronizer of the common cells (``hce_sync_2ff``); the window closes at
the third aclk edge after the release of ``rst_ni``, once the synchronized reset has been seen
asserted and released. An ``aresetn`` resets the front end into the window. In the window:

* a B or R response already offered stays offered until taken (its register is not reset);
* the access at the head of each path, and every access that arrives, answers SLVERR (read
  data 0) without reaching the register port, one per cycle per path;
* a forwarded access outstanding at the reset (request offered or sent, response not yet
  taken) answers SLVERR, and ``csr_req_valid_o`` is held low, so no request of before the reset
  reaches the crossing after its release and no stale response is waited for (the crossing is
  reset with the register file, and ``csr_rsp_ready_o`` is high only while a request sent after
  the window waits).

Accesses that wait for an occupied B or R register. An access accepted into a skid buffer while
its path's B or R register holds a response that the manager does not take (BREADY or RREADY
low) cannot be answered in the window. At the last cycle of the window the front end counts the
AW and AR entries held in its skid buffers (two per path at most, the ones accepted in that
cycle included); that many heads of each path answer SLVERR after the window, whenever their B
or R register becomes free, without reaching the registers or the crossing. So every access
whose AW or AR was accepted before the window closed answers either with the response it got
before the reset or SLVERR, never with a register access after the release.

Register file
-------------

- Byte strobes are honoured on every RW register; unimplemented bits read 0.
- ``QREG_SIZE`` saturates each field to 2..12 at the write, so ``qcfg_o`` always carries a
  legal ring size for the queue manager and the completion writer.
- ``sq_tail_wr_o`` / ``cq_head_wr_o`` pulse for one cycle for each write of ``SQ_TAIL`` /
  ``CQ_HEAD``, registered, in the first cycle in which ``qcfg_o`` holds the new value.
  ``restart_o`` / ``abort_o`` pulse for a ``CMD`` write with bit 0 / bit 1.
- Interrupts: ``INTR_RAW`` bit q is set by ``cq_irq_i[q]``, bit 16 by an error record reaching
  the log; a write-1-to-clear in the same cycle as a set leaves the bit set. ``irq_cq_o`` and
  ``irq_err_o`` are ``INTR_RAW & INTR_MASK``, registered.
- Key load: ``KEY_DATA`` words are write-only; ``KEY_CTRL`` with commit loads slot, length and
  policy and raises ``key_load_valid_o``; payload and valid are held until ``key_load_ready_i``;
  the key words are cleared in the cycle the key is taken. ``zeroize`` is always 0 here
  (zeroization is the forwarded ``KEY_ZEROIZE`` register).
- Per-queue idle (``QREG_STATUS[1]``) is formed here: no job in flight and SQ head equal to the
  tail (masked to the ring size).
- Interrupt coalescing per queue (``QREG_IRQ_COAL``): an 8-bit pending count and a 16-bit
  timer per queue. A ``cq_irq_i[q]`` pulse with threshold 0 or 1 sets ``INTR_RAW[q]`` as
  before; with threshold N >= 2 it increments the pending count, sets ``INTR_RAW[q]`` and
  clears the count when the count reaches N, and starts the timer when the count leaves 0.
  The timer counts down from T; reaching 1 with a non-zero count sets ``INTR_RAW[q]`` and clears
  the count. A write of the register clears the count and the timer. The raise is one cycle
  after the pulse (registered, as the per-CQ status bits before).
- Per-queue counters (``QREG_CPL_CNT``, ``QREG_ERR_CNT``): 32-bit incrementers on the
  completion writer's ``cw_cpl_done`` and ``cw_err`` pulses (``cpl_done_valid_i`` /
  ``cpl_done_queue_i``, ``cpl_err_valid_i`` / ``cpl_err_queue_i``); a write clears; an event
  in the clearing cycle counts as the first.
- ``REG_FEATURE`` reads ``hce_pkg::HCE_FEATURES``.
- Error interrupt: ``ERR_CAUSE`` bits are set by the RAS block's cause pulses
  (``err_cause_i``: job record logged, no-job record logged, record dropped); ``INTR_RAW[16]``
  is set in the same cycle by any pulse whose ``ERR_CAUSE_EN`` bit is set. A set wins over a
  write-1-to-clear in the same cycle, in both registers.

RAS block (hce_ras)
-------------------

- Error log: 16-entry ``hce_sync_fifo`` of ``hce_err_rec_t`` (the rule of which events make
  records is on the Register map page, Error log). Record sources: the completion writer
  (``err_rec_*``; ``err_rec_ready_o`` is always high, so it is never stalled), the scrub
  reports of the read reorder buffer and the descriptor buffer (``rdbuf_scrub_*``,
  ``descbuf_scrub_*``: a pulse with the word address) and the engine's scrub reports (RAS event
  FIFO words with neither ``corr`` nor ``uncorr`` set). The completion writer's record goes to
  the log in the cycle it arrives; each scrub-report source has a one-entry holding register
  that is written into the log in a cycle without a completion-writer record (fixed priority:
  read buffer, descriptor buffer, engine). A record that finds the log full, or a scrub report
  that finds its holding register full, is dropped: the overflow flag is set and the dropped
  count incremented. No-job records are built here: the RAM's ECC status, RAM id, word
  address, SQ index ``ERRLOG_NO_JOB_SQ_IDX`` (0xFFFF), queue 0, tag the core of the engine
  event. The head record reads through ``ERRLOG_DATA0..2`` (zero when empty); ``ERRLOG_POP``
  removes it, with bit 8 also clearing the overflow flag and the dropped count.
- Error causes: ``err_cause_o`` pulses, registered, one cycle after a completion-writer record
  is logged (job), a no-job record is logged (RAM) or any record is dropped (overflow), and
  one cycle after an injection write or a CSR key operation is refused (bits 5 and 6).
- Counters: per RAM id, 16-bit saturating corrected and uncorrectable counts (one register,
  low and high half). Sources: the read reorder buffer's and the descriptor buffer's
  ``hce_ecc_evt_t`` (aclk, scrub reads included) and the counted words of the RAS event FIFO
  from the engine domain (``hce_ras_evt_t``, always ready). Events are registered once; two
  sources of one RAM id in one cycle add two. A write to the counter clears it (events of that
  cycle are dropped).
- Injection: ``inj_o[r]`` carries ``arm`` only for the RAM id selected by ``INJECT[3:0]``, with
  the common ``dbl``, ``bit_a`` and ``bit_b``; only ``RAM_RD_BUF`` and ``RAM_DESC_BUF`` have a
  receiver in the bus domain. The arm clears when the selected RAM's ``inj_fired_i`` bit
  pulses. ``inj_eng_o`` is high while ``INJECT[3:0]`` names a RAM other than those two, and
  routes reads of ``INJECT`` to the engine copy (Front end). The engine copy is written by the
  same writes over the CSR crossing (Engine front end page, Engine registers).
- ``SCRUB_CTRL`` drives ``scrub_o`` (``hce_scrub_ctrl_t``, a level) to the scrubbers of the
  read reorder buffer and the descriptor buffer, through ``hce_bus_top``.
- Locks (``hce_ras_lock``, register map page, Locks): ``REG_LOCK`` (INJ_LOCK and KEY_CSR_LOCK,
  write-1-to-set, sticky until reset; the synchronized ``inj_en_i`` from ``hce_cdc`` and the
  "allowed" bit read-only) and ``REG_LOCK_CNT`` (refused injection writes, refused CSR key
  operations, 16-bit saturating halves, any write clears). ``inj_allow_o`` (synchronized
  ``inj_en_i`` and not INJ_LOCK) is the ``allow_i`` of this side's ``hce_inj_regs``: low, it
  reads INJECT and INJECT_BITS as zero, ignores their writes (``refused_o``, counted and cause
  bit 5), returns their fields to reset and drops the arm in the same cycle; ``inj_eng_o`` is
  low then, so reads of INJECT stay local. The front end sends a forwarded INJECT or
  INJECT_BITS write with zero byte strobes while ``inj_allow_i`` is low, so the engine copy
  never takes a write this copy refused. ``inj_lock_o`` (the INJ_LOCK flop) goes to
  ``hce_cdc``, which synchronizes it and ``inj_en_i`` into eclk for the engine copy.
  ``key_csr_lock_o`` goes to the key-load arbiter, whose ``refused_o`` pulse comes back as
  ``key_refused_i`` (counted, cause bit 6); the register file ignores KEY_DATA writes while it
  is set.

Parameters
----------

``NUM_QUEUES`` (1..8), ``NUM_CORES`` (1..4), ``NUM_CONTEXTS`` (4..64), ``NUM_KEYS`` (2..16),
``AXI_DATA_W`` (64 or 128), ``RD_OUTSTANDING`` (power of 2, 2..16), ``RD_BUF_BYTES``
(512..4096), ``WR_OUTSTANDING`` (2..8), ``PREFETCH_PER_QUEUE`` (4), ``TREE_STACK_ENTRIES``
(64), ``DISPATCH_WINDOW`` (4..16); all checked at elaboration and readable in CFG0..CFG3.

Timing
------

``syn/synth_unit.sh hce_csr rtl/ras/ras.f,rtl/csr/csr.f aclk`` (Datacenter-RoT parameters,
ASAP7 RVT slow corner, 2000 ps, before placement): 26,951 cells (4,404 flops), worst setup slack
920 ps (forwarded response into the per-queue counters through the write of a register held on
both sides), hold slack 37 ps. The engine registers and the RAS event collector (eclk, 2500 ps):
1,601 cells and 1,338 ps, 3,441 cells and 1,384 ps (``syn/synth_unit.sh hce_eng_regs`` and
``hce_ras_evt_arb`` with ``rtl/disp/disp.f eclk``). Run once; no make target.

Verification
------------

``dv/unit/csr`` (cocotb with the cocotbext-axi ``AxiLiteMaster`` on the harness
``tb_hce_csr``, Verilator with assertions, ``make`` and ``make CONFIG=sb``): reset values of
every register and SLVERR on every unmapped offset; access types with random data and strobes;
back-to-back throughput (one read and one write per cycle) and random stalls with an own
cycle-level driver; interrupts including a set against a write-1-to-clear; error log with
overflow; counters, saturation, injection and scrub; key load with back-pressure; forwarding
with a random engine responder and path independence; the queue-manager interface and its
pulses; the doorbell latency (``test_csr_doorbell``: an SQ_TAIL write accepted in cycle 0 puts
the new tail on ``qcfg_o`` with the ``sq_tail_wr_o`` pulse, and BVALID, in cycle 2; with the
queue manager's 1 cycle from the new tail to AR valid, the doorbell write reaches the
descriptor AR in 3 cycles); no-job records of the three scrub-report sources, one record per
source in one cycle in the specified order, error causes with their enables, a held report at
a full log and a dropped one (``test_csr_rasrec``); coalescing by count, by timer (1, 7 and 40
cycles), the count threshold stopping the timer and the per-queue counters
(``test_csr_coal``); an engine-only reset with a forwarded read and write outstanding and local
accesses across the assertion, every access completing, no request offered in the reset, reset
values after it (``test_csr_ereset``). The engine side of the CSR crossing is a responder that
keeps the engine copies of the registers held on both sides (``csr_engine.py``); the engine
registers themselves are exercised only at the top level. The bound ``hce_axil_chk`` (on the
port reset) checks the AXI4-Lite protocol on every test.
