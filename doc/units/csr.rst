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

RAS block (hce_ras)
-------------------

- Error log: 16-entry ``hce_sync_fifo`` of ``hce_err_rec_t``. ``err_rec_ready_o`` is always
  high so the completion writer is never stalled; a record that finds the log full is not
  offered to the FIFO, it sets the sticky overflow flag. The head record reads through
  ``ERRLOG_DATA0..2`` (zero when empty); ``ERRLOG_POP`` removes it, with bit 8 also clearing
  the overflow flag.
- Counters: per RAM id, 16-bit saturating corrected and uncorrectable counts (one register,
  low and high half). Sources: the read reorder buffer's and the descriptor buffer's
  ``hce_ecc_evt_t`` (aclk) and the RAS event FIFO from the engine domain (``hce_ras_evt_t``,
  always ready). Events are registered once; two sources of one RAM id in one cycle add two. A
  write to the counter clears it (events of that cycle are dropped).
- Injection: ``inj_o[r]`` carries ``arm`` only for the RAM id selected by ``INJECT[3:0]``, with
  the common ``dbl``, ``bit_a`` and ``bit_b``; ``inj_core_o`` selects the core for per-core
  engine RAMs. The arm clears when the selected RAM's ``inj_fired_i`` bit pulses. The engine
  domain receives ``inj_o`` and ``inj_core_o`` as quasi-static values through the top level's
  crossing and returns the fired pulses.
- ``SCRUB_CTRL`` drives ``scrub_en_o`` and ``scrub_interval_o`` (quasi-static, crossed by the
  top level).

Parameters
----------

``NUM_QUEUES`` (1..8), ``NUM_CORES`` (1..4), ``NUM_CONTEXTS`` (4..64), ``NUM_KEYS`` (2..16),
``AXI_DATA_W`` (64 or 128), ``RD_OUTSTANDING`` (power of 2, 2..16), ``RD_BUF_BYTES``
(512..4096), ``WR_OUTSTANDING`` (2..8), ``PREFETCH_PER_QUEUE`` (4), ``TREE_STACK_ENTRIES``
(64), ``DISPATCH_WINDOW`` (4..16); all checked at elaboration and readable in CFG0..CFG3.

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
descriptor AR in 3 cycles). The bound ``hce_axil_chk`` checks the AXI4-Lite protocol on every
test.
