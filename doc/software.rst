Software
========

``sw/`` holds what software needs to drive the block: ``sw/include/hce_regs.h`` (register
offsets and fields), ``sw/include/hce_desc.h`` (descriptor and completion record as C structs,
operation, algorithm, flag and status codes) and a small bare-metal driver in C11
(``sw/include/hce_drv.h``, ``sw/hce_drv.c``). The driver has no OS layer, allocates nothing
and keeps no global state. The values in the headers are those of the hardware package
``hce_pkg``, and the host test checks every offset and code against it. This page follows the
programming model and uses the driver calls. Each call maps to a few register accesses, so the
same steps apply to software that does not use the driver.

Register access and memory ordering
-----------------------------------

All registers are 32 bits wide and are accessed as whole words. The driver reaches them through
``hce_mmio_t``: ``read32`` and ``write32`` take a byte offset in the AXI4-Lite space, and
``ctx`` is passed back to them unchanged. The same driver code therefore runs on any SoC bus or
against a test harness.

The rings are in memory that both the CPU and the engine can reach. The optional ``fence`` hook
orders ring memory against register accesses, and the driver calls it at three points:

* after writing descriptors and before the ``SQ_TAIL`` doorbell;
* after seeing a record's phase bit and before reading the rest of the record;
* after reading a record and before the ``CQ_HEAD`` write, which lets the engine reuse the
  entry.

Without a hook the driver uses a C11 sequentially consistent fence. On a SoC where the rings are
cached and the interconnect is not coherent, the hook must also clean or invalidate the cache
lines.

.. code-block:: c

   static uint32_t rd(void *ctx, uint32_t off) {
     return *(volatile uint32_t *)((uintptr_t)ctx + off);
   }
   static void wr(void *ctx, uint32_t off, uint32_t v) {
     *(volatile uint32_t *)((uintptr_t)ctx + off) = v;
   }

   hce_dev_t dev;
   hce_mmio_t mmio = {rd, wr, NULL, (void *)HCE_BASE_ADDR};
   if (hce_init(&dev, &mmio) != HCE_OK) { /* ID or major version mismatch */ }
   hce_enable(&dev, true);                 /* CTRL.enable */

``hce_init`` checks ``ID`` (``0x48434531``, "HCE1") and the major version in ``VERSION[31:16]``.
It then reads the number of cores, queues, contexts and keys from ``CFG0``.

Queue bring-up
--------------

A queue is a submission ring of ``2**sq_log2`` 64-byte descriptors (64-byte aligned) and a
completion ring of ``2**cq_log2`` 16-byte records (16-byte aligned). Both log2 sizes are 2 to 12,
and both addresses are below ``2**48``.

.. code-block:: c

   static _Alignas(64) hce_desc_t sq[64];
   static _Alignas(16) hce_cpl_t  cq[64];
   hce_queue_t q0;
   hce_queue_cfg_t cfg = {
     .sq = sq, .sq_bus = bus_addr(sq), .cq = cq, .cq_bus = bus_addr(cq),
     .sq_log2 = 6, .cq_log2 = 6, .weight = 1, .halt_on_error = true,
   };
   hce_queue_setup(&dev, &q0, 0, &cfg);

``hce_queue_setup`` makes these accesses in this order:

1. It writes ``QCTRL`` = 0. While a queue is disabled, the engine holds it in reset: the SQ head
   and CQ tail are 0, the CQ phase is 1, and the queue takes the ``SQ_TAIL`` and ``CQ_HEAD``
   values written in the meantime.
2. It writes ``SQ_BASE_LO/HI``, ``CQ_BASE_LO/HI``, ``SIZE`` (``[3:0]`` SQ log2, ``[11:8]``
   CQ log2), ``CQ_HEAD`` = 0 and ``SQ_TAIL`` = 0.
3. It clears the CQ memory, so that no stale entry carries phase 1, and calls the fence.
4. It writes ``QCTRL`` with enable (bit 0), the halt policy (bit 1: HALT, else CONTINUE) and the
   weighted round-robin weight (bits 15:8, where 0 counts as 1).

Set up a queue only while it has no jobs in flight. For a running queue, first abort it and
consume its records (see below). ``hce_queue_disable`` clears ``QCTRL``.

Submission
----------

The builders fill a descriptor in the layout of the programming model. Every reserved byte is
zero, and multi-byte fields are stored little-endian.

.. code-block:: c

   hce_desc_t d[2];
   hce_desc_hash(&d[0], HCE_ALG_SHA3_256, /*tag*/ 1, src_bus, src_len, dst_bus, 0);
   hce_desc_cshake(&d[1], HCE_ALG_CSHAKE256, 2, src_bus, src_len, dst_bus, 64,
                   ns_bus, n_len, s_len);          /* N then S at ns_bus */
   d[1].flags |= HCE_FLAG_IRQ;                     /* CQ interrupt after this record */
   if (hce_submit(&q0, d, 2) == HCE_E_FULL) { /* retry after completions */ }

The builders behave as follows:

* ``hce_desc_hash`` builds a one-shot HASH job (``first`` and ``last`` set) for any of the 14
  algorithm codes. An output length of 0 selects the algorithm's default length, and XOFs
  accept any length.
* ``hce_desc_cshake`` also sets the auxiliary buffer: the function name N (``aux_len0`` bytes)
  followed by the customization string S (``aux_len1`` bytes), in one buffer.
* ``hce_desc_session(&d, ctx_slot, session)`` turns a descriptor into a session part:
  ``HCE_FLAG_FIRST`` starts a session, 0 is an update, ``HCE_FLAG_LAST`` finishes it, and
  ``HCE_FLAG_SQUEEZE`` alone continues the XOF output of a finished session.
* ``hce_desc_sample(&d, alg, tag, seed, seed_len, dst, n, g, w, q, coef_bytes, map)`` builds
  a SAMPLE job (``params.sample``, ``hce_sample_params_t``): N coefficients of 2 or 4 bytes
  from SHAKE128 or SHAKE256 of the seed, with ``out_len = n * coef_bytes``; it returns
  ``HCE_E_INVAL`` for any parameter the descriptor rules refuse (programming page, "SAMPLE
  jobs"), so such a descriptor never reaches the ring. ML-KEM SampleNTT is
  ``hce_desc_sample(&d, HCE_ALG_SHAKE128, tag, rho_j_i, 34, dst, 256, 12, 12, 3329, 2,
  HCE_SAMPLE_MAP_NONE)``.
* For CHAIN and TREE jobs, software sets ``op`` and fills ``params.chain`` or ``params.tree``
  (``hce_chain_params_t``, ``hce_tree_params_t``). Store their multi-byte fields through
  ``hce_le16/32/64``.

``hce_submit`` copies ``n`` descriptors into the SQ at the software tail, calls the fence and
writes the new tail (modulo the ring size) to ``SQ_TAIL`` once for the whole batch. One SQ
entry always stays empty, so a full ring is told apart from an empty one. When the cached view
of the ring lacks room, the driver re-reads ``SQ_HEAD``. If the ring still lacks room, it
returns ``HCE_E_FULL`` and writes nothing.

Jobs of a queue start in SQ order and may complete out of order. The record's ``tag`` and
``sq_idx`` identify the job. ``HCE_FLAG_FENCE`` makes a job wait until every earlier job of its
queue has completed.

Completion polling and interrupts
---------------------------------

.. code-block:: c

   hce_cpl_t c;
   while (hce_poll(&q0, &c) == 1) {
     if (c.status != HCE_ST_OK) { /* see error handling */ }
     /* c.tag, c.sq_idx, c.out_bytes, c.detail */
   }

Each record carries a phase bit (byte 7, bit 0). The bit is 1 on the first pass around the CQ
and flips on every later pass. ``hce_poll`` works as follows:

* It compares the phase bit of the entry at the software CQ head with the phase it expects. It
  starts by expecting 1, and it flips the expected phase when its head wraps to entry 0.
* On a match, it calls the fence, copies the record in CPU byte order, advances the head and
  writes it to ``CQ_HEAD``. It then returns 1.
* An entry left from the previous pass carries the other phase, so the poller never takes it
  as new. Software never needs to read ``CQ_TAIL``.

The engine launches a job only while it holds a CQ reservation, so the CQ cannot overflow. A
queue whose CQ is full stalls until software consumes records. No other queue is affected.

Interrupts: ``INTR_RAW`` bit ``q`` is set after a record of queue ``q`` whose descriptor had
``HCE_FLAG_IRQ``, and bit 16 is set when an error-log record arrives. ``INTR_MASK`` enables the
outputs (``hce_intr_enable``), and ``INTR_STATUS`` is raw AND mask (``hce_intr_status``). An
interrupt handler clears the bit first (``hce_intr_clear``, write one to clear) and then polls
the CQ until it is empty. A record that lands during the poll then raises the interrupt again
instead of being missed.

.. code-block:: c

   uint32_t st = hce_intr_status(&dev);
   hce_intr_clear(&dev, st);
   if (st & HCE_INTR_CQ(0)) { while (hce_poll(&q0, &c) == 1) { /* ... */ } }
   if (st & HCE_INTR_ERR) {
     hce_errlog_rec_t r;
     while (hce_errlog_pop(&dev, &r) == 1) { /* ... */ }
   }

Error handling, abort and restart
---------------------------------

A job that fails ends with a non-OK status in its record. The status codes are listed in the
programming model (``enum hce_status``), and ``detail`` names the failing field, RAM address or
slot. The engine also writes an error-log record. ``hce_errlog_pop`` reads it from
``ERRLOG_DATA0..2``: status, RAM id, queue, tag, SQ index and RAM address or slot. It then pops
the record by writing ``ERRLOG_POP``. When the log has overflowed, the pop also clears the
overflow flag, and the driver reports the overflow in ``rec.overflow``.

What happens next depends on the queue's policy:

* CONTINUE: the queue goes on with its next descriptor.
* HALT: the queue stops launching. ``QSTATUS`` bit 0 (``HCE_QSTATUS_HALTED``) is set; bits 15:8
  give the jobs still in flight, and bit 1 shows that the queue is idle. Jobs already running
  complete normally. Software then chooses one of two paths:

  * resume: ``hce_queue_restart`` (``QCMD`` bit 0). The queue continues with its first
    descriptor not yet launched.
  * drop the rest: ``hce_queue_abort`` (``QCMD`` bit 1). Every descriptor up to the current SQ
    tail completes: queued ones with ``ABORTED``, running ones with ``ABORTED`` unless they
    finish first. Software polls until
    those records are in and the queue reports halted, then calls ``hce_queue_restart`` before
    submitting new work. A restart issued while the abort is still running is ignored.

A failed completion-record write cannot be reported in the CQ. It is logged, raises the error
interrupt and halts the queue whatever its policy. It also closes the queue's CQ: the records of
the queue's later completions are not written but logged (status WRITE_BUS, address 0xFFFF,
after the job's own error record), until software disables the queue, waits until it is idle,
clears the CQ memory and enables it again with SQ_TAIL and CQ_HEAD at 0.

Build and test
--------------

The driver and its host test build with gcc's ``-std=c11 -Wall -Wextra -Werror -O2``. The test
``sw/test/test_hce_drv.c`` runs the driver against a fake register file and checks the
following:

* every register offset and enumeration value in the headers against ``rtl/pkg/hce_pkg.sv``,
  which it takes as its argument;
* the queue bring-up write sequence;
* descriptor and completion-record bytes against layouts written by hand from the programming
  model;
* the doorbell values, one doorbell per batch, and SQ-full handling with wrap;
* CQ polling across three phase flips;
* the abort, restart, interrupt and error-log accesses.

The test runs against the fake register file only; the driver has not yet been run against the
RTL.

.. code-block:: sh

   mkdir -p build/sw
   gcc -std=c11 -Wall -Wextra -Werror -O2 -Isw/include sw/hce_drv.c sw/test/test_hce_drv.c \
       -o build/sw/test_hce_drv && build/sw/test_hce_drv rtl/pkg/hce_pkg.sv
