Register map
============

The CSR block (``hce_csr``) is an AXI4-Lite subordinate with 32-bit data and a 14-bit byte
address (16 KiB). All registers are 32-bit words; the two low address bits are ignored. This
page lists every register exactly as implemented, with its access type and reset value.

Access types and responses
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Type
     - Behaviour
   * - RO
     - Read only. A write answers **SLVERR** and changes nothing.
   * - RW
     - Read and write. Writes honour the byte strobes; bits that are not implemented read 0
       and ignore writes.
   * - RW1C
     - Read; writing 1 to a bit clears it, writing 0 leaves it. A set event in the same cycle
       as the clear wins (the bit stays set).
   * - WO
     - Write only; reads return 0 with OKAY.
   * - WC
     - Read; any write (any data) clears the register.
   * - FWD
     - Forwarded to the engine domain over the CSR crossing; data and response (OKAY or
       SLVERR) come from the engine-domain register block.

An offset that is neither a register below nor forwarded answers **SLVERR** (reads return 0,
writes have no effect). Per-queue blocks of queues at or above ``NUM_QUEUES`` are unmapped.

Forwarded ranges: ``0x548`` to ``0x58B`` (``KEY_STATUS``, ``KEY_PENDING``,
``CTX_INVALIDATE``, ``CTX_VALID_LO``, ``CTX_VALID_HI`` and the words between them) and every
offset at or above ``0x800`` (``ENG_REG_BASE``). One forwarded access is outstanding at a time;
the read and write paths are otherwise independent (a forwarded read does not delay local
writes and vice versa).

Registers held on both sides (``INJECT``, ``INJECT_BITS``, ``SCRUB_CTRL``): a write is sent to
the engine-domain register block over the CSR crossing and, when its OKAY response arrives,
applied to the CSR block's own copy in the same cycle as the write response (so both copies
always hold the same value); the response is SLVERR if either side answers SLVERR (neither does
for these offsets outside a reset). Reads of
``INJECT_BITS`` and ``SCRUB_CTRL`` are local (both copies hold the same value). A read of
``INJECT`` returns the copy of the side that holds the injection target: it is local while
``INJECT[3:0]`` names a bus-domain RAM (``RAM_RD_BUF``, ``RAM_DESC_BUF``) and forwarded
otherwise, so the arm bit read is the one that the target's fired report clears.

Timing: a local access answers 2 cycles after its address (and data) handshake; the block
sustains one read and one write per cycle. A forwarded access, and a write of a register held on
both sides, answers after the crossing round trip.

Accesses during an engine-domain reset
--------------------------------------

The AXI4-Lite port is reset by ``aresetn`` only; the registers behind it are reset by either
reset (``hce_reset``). When ``eresetn`` alone is asserted, every AXI4-Lite transaction open at
the reset completes with a normal handshake: a write response or read data that was already
offered stays offered until taken; an access that had been accepted but not answered (also one
that waits behind a B or R response the manager does not take for the whole reset), and every
access that arrives from the cycle the register reset asserts to three aclk cycles after its
release, answers **SLVERR** with read data 0 and no effect. A forwarded access whose
request was sent before the reset answers SLVERR as well (the crossing is reset and its
response never comes). The reset values of every register apply from the release on.

Global registers
----------------

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - Offset
     - Name
     - Type
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x48434531
     - [31:0] "HCE1"
   * - 0x004
     - VERSION
     - RO
     - 0x00010000
     - [31:16] major 1, [15:0] minor 0
   * - 0x008
     - CFG0
     - RO
     - parameters
     - [7:0] NUM_CORES, [15:8] NUM_QUEUES, [23:16] NUM_CONTEXTS, [31:24] NUM_KEYS
   * - 0x00C
     - CFG1
     - RO
     - parameters
     - [7:0] AXI data bytes (AXI_DATA_W / 8), [15:8] RD_OUTSTANDING, [23:16] WR_OUTSTANDING,
       [31:24] PREFETCH_PER_QUEUE
   * - 0x010
     - CFG2
     - RO
     - parameters
     - [15:0] RD_BUF_BYTES, [23:16] TREE_STACK_ENTRIES, [31:24] DISPATCH_WINDOW
   * - 0x014
     - CFG3
     - RO
     - 0x00003006
     - [7:0] AXI ID width (6), [15:8] address width (48)
   * - 0x018
     - FEATURE
     - RO
     - build
     - one bit per function this build runs (``hce_pkg::HCE_FEATURES``): [0] SHA-2,
       [1] SHA-3 and SHAKE, [2] cSHAKE, [3] HMAC, [4] KMAC, [5] CHAIN, [6] TREE,
       [7] multi-part sessions (context store), [8] key store, [9] dual-lane pairing,
       [10] retry after a single-group parity error, [11] scrubbing of the descriptor and read
       buffers, [12] scrubbing of the engine-domain RAMs, [13] injection into the engine-domain
       RAMs and the state-bank parity, [14] CQ interrupt coalescing, [15] per-queue completion
       and error counters, [16] SAMPLE jobs (rejection sampling; without it op 5 is
       DESC_INVALID), [17] two SHA-2 rounds per cycle (an option), [18] masked Keccak jobs
       (the MASKED_KECCAK option: the descriptor's masked flag is legal; ``ENT_*``), [21] idle
       clock gating of the clusters (``CG_CTRL``, ``CG_GATED``); other bits read 0
   * - 0x020
     - CTRL
     - RW
     - 0x00000000
     - [0] engine enable (queues launch jobs only while set)
   * - 0x024
     - STATUS
     - RO
     - --
     - [0] idle: no descriptor read, job, reservation or engine abort pending in the queue
       manager
   * - 0x040
     - INTR_RAW
     - RW1C
     - 0x00000000
     - [NUM_QUEUES-1:0] CQ interrupt of queue q (set by the completion writer after a record
       with the irq flag, subject to the queue's coalescing, see IRQ_COAL), [16] error (set in
       the cycle a cause of ERR_CAUSE that is enabled in ERR_CAUSE_EN occurs)
   * - 0x044
     - INTR_MASK
     - RW
     - 0x00000000
     - same bits as INTR_RAW; 1 = enabled
   * - 0x048
     - INTR_STATUS
     - RO
     - 0x00000000
     - INTR_RAW & INTR_MASK; bit q drives ``irq_cq_o[q]``, bit 16 drives ``irq_err_o``
       (both registered, one cycle after the status)
   * - 0x04C
     - ERR_CAUSE
     - RW1C
     - 0x00000000
     - sticky causes of the error interrupt: [0] an error-log record of a non-OK completion
       was logged, [1] a no-job record of an uncorrectable RAM word was logged (see Error
       log), [2] a record was dropped because the log was full, [3] entropy (MASKED_KECCAK: a
       seed word equal to the one before it, or a masked job ended ENTROPY_TIMEOUT), [4] a
       verified job's ST_FAULT record was logged (VERIFY builds), [5] an injection register
       write was refused (see Locks), [6] a CSR key load or zeroize was refused (see Locks),
       [7] an inline STREAM_TID or PACKET_TOO_LONG record was logged (``INLINE_EN`` builds;
       other inline packet records set [0]). A cause sets its bit whether or not it is enabled.
   * - 0x050
     - ERR_CAUSE_EN
     - RW
     - 0x000000FF
     - [7:0] causes that set INTR_RAW[16]; 1 = enabled

For the Datacenter-RoT build CFG0..CFG2 read 0x10400804, 0x04081010 and 0x10401000; for the
Secure-boot build 0x02040201, 0x04020208 and 0x04400200. CFG0..CFG3 hold every configuration
parameter of the build (``NUM_CORES``, ``NUM_QUEUES``, ``NUM_CONTEXTS``, ``NUM_KEYS``,
``AXI_DATA_W``, ``RD_OUTSTANDING``, ``WR_OUTSTANDING``, ``PREFETCH_PER_QUEUE``,
``RD_BUF_BYTES``, ``TREE_STACK_ENTRIES``, ``DISPATCH_WINDOW``) and the fixed widths.

The error interrupt: ``irq_err_o`` is INTR_STATUS bit 16. INTR_RAW[16] is set by each
enabled cause event (one per logged record, one per dropped record), so software that clears
INTR_RAW[16] and then finds ERRLOG_STATUS non-empty has not lost an interrupt: the set wins
over a clear in the same cycle.

Per-queue registers
-------------------

Queue q occupies ``0x100 + q * 0x40`` to ``0x13F + q * 0x40``; offsets below are within the
block. Offset 0x3C of each block is unmapped.

.. list-table::
   :header-rows: 1
   :widths: 10 16 8 14 52

   * - Offset
     - Name
     - Type
     - Reset
     - Fields
   * - 0x00
     - SQ_BASE_LO
     - RW
     - 0x00000000
     - [31:6] SQ base address bits 31:6; [5:0] read 0 (64-byte aligned)
   * - 0x04
     - SQ_BASE_HI
     - RW
     - 0x00000000
     - [15:0] SQ base address bits 47:32; [31:16] read 0
   * - 0x08
     - CQ_BASE_LO
     - RW
     - 0x00000000
     - [31:4] CQ base address bits 31:4; [3:0] read 0 (16-byte aligned)
   * - 0x0C
     - CQ_BASE_HI
     - RW
     - 0x00000000
     - [15:0] CQ base address bits 47:32
   * - 0x10
     - SIZE
     - RW
     - 0x00000202
     - [3:0] log2 of the SQ entries, [11:8] log2 of the CQ entries. A written value below 2
       is stored as 2 and above 12 as 12 (4 to 4096 entries); the read returns the stored
       value.
   * - 0x14
     - SQ_TAIL
     - RW
     - 0x00000000
     - [11:0] doorbell: software producer index; the queue manager fetches descriptors up to
       it (entries from SQ_HEAD to SQ_TAIL - 1 are submitted)
   * - 0x18
     - SQ_HEAD
     - RO
     - 0x00000000
     - [11:0] first SQ index that has not left the queue manager (as a job to the engine
       or as a completion written without running it); entries before it are no longer read
       and may be reused by software. Entries from SQ_HEAD to SQ_TAIL - 1 belong to the
       engine and may be read more than once (a HALT discards prefetched copies and reads
       them again)
   * - 0x1C
     - CQ_HEAD
     - RW
     - 0x00000000
     - [11:0] software consumer index of the CQ
   * - 0x20
     - CQ_TAIL
     - RO
     - 0x00000000
     - [11:0] CQ producer index (completion writer)
   * - 0x24
     - CTRL
     - RW
     - 0x00000100
     - [0] enable, [1] halt policy (1 = HALT on error: no further descriptor of the queue is
       issued until a restart; 0 = CONTINUE), [15:8] WRR weight: launches of the queue per
       arbitration round (0 acts as 1); a queue with descriptors submitted throughout a round
       gets exactly this many launches in it
   * - 0x28
     - STATUS
     - RO
     - 0x00000002
     - [0] halted, [1] idle (no completion outstanding and SQ head equal to SQ_TAIL), [15:8]
       completions outstanding: descriptors that left the queue manager as a job or a direct
       completion and whose completion record has not had its BRESP yet
   * - 0x2C
     - CMD
     - WO
     - --
     - [0] restart (leave HALT; ignored while an abort is in progress; also reopens a CQ that a
       failed record write closed, at CQ_TAIL with that entry's phase: completion writer,
       Record-write errors), [1] abort (complete
       every queued and prefetched descriptor ABORTED and ask the engine to end the queue's
       running jobs; the queue is halted when done). Both bits may be set in one write.
       Restart once STATUS shows no job in flight: an error completion of a job launched
       before the halt (ABORTED included) applies the HALT policy again when it arrives.
   * - 0x30
     - IRQ_COAL
     - RW
     - 0x00000000
     - CQ interrupt coalescing: [7:0] count threshold N, [31:16] timer T in aclk cycles.
       N = 0 or 1: every completion with the irq flag sets INTR_RAW[q] (no coalescing).
       N >= 2: such completions are counted as pending; INTR_RAW[q] is set when the pending
       count reaches N, or, with T > 0, T cycles after the first pending completion,
       whichever comes first; either clears the pending count and stops the timer. A write
       of IRQ_COAL clears the pending count and the timer (pending completions are not
       signalled; software reads the CQ after changing the setting).
   * - 0x34
     - CPL_CNT
     - WC
     - 0x00000000
     - completion records of the queue whose write finished (any status, also a failed record
       write); wraps at 2^32; any write clears it (an event in that cycle counts as the first)
   * - 0x38
     - ERR_CNT
     - WC
     - 0x00000000
     - completion records of the queue with a status other than OK written successfully;
       wraps; any write clears it (an event in that cycle counts as the first)

Queue rules: clearing CTRL.enable stops the queue's fetching and launching at once: no
descriptor of the queue leaves the queue manager after it (those granted or prefetched are
dropped without a record and stay submitted), except one already offered to the engine or the
completion writer and waiting for it. A disable during an abort ends it: descriptors already
granted leave ABORTED; the others stay submitted and are dropped with the ring state. Once the
queue's descriptor reads have returned and nothing of it is left in the queue manager, its ring
state there is reset (SQ head 0, prefetched descriptors dropped, HALT and abort cleared), also
when CTRL.enable is set again before: until then the queue reads and launches no descriptor;
jobs in flight still complete. Their records, and
those of descriptors that had already left the queue manager, are written into the CQ as usual,
at CQ_TAIL with the current phase, and raise the queue's interrupt as usual: the completion
writer keeps CQ_TAIL and the phase while the queue is disabled, and no other queue waits for
them. Before changing the ring bases or sizes or enabling the queue again, software waits until
STATUS shows no job in flight, takes the remaining records from the CQ up to CQ_TAIL, and sets
SQ_TAIL and CQ_HEAD to 0. Setting CTRL.enable again returns CQ_TAIL to 0 and the phase to 1
(after the BRESP of a record still being written, if any), so the first record of the re-enabled
queue goes to CQ entry 0 with phase 1. Ring bases and sizes may be changed only while the queue
is disabled.

RAS registers
-------------

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - Offset
     - Name
     - Type
     - Reset
     - Fields
   * - 0x400
     - ERRLOG_STATUS
     - RO
     - 0x00000000
     - [7:0] records in the log (0..16), [8] overflow: a record was dropped because the log
       was full, [31:16] records dropped (saturates at 0xFFFF); both cleared by ERRLOG_POP
       with bit 8
   * - 0x404
     - ERRLOG_DATA0
     - RO
     - 0x00000000
     - head record: [7:0] status, [11:8] RAM id (``RAM_NONE`` = 0xF for an error that is not
       a RAM error), [14:12] queue, [15] no job (the SQ index is 0xFFFF: a RAM error that no
       completion reports); 0 when the log is empty
   * - 0x408
     - ERRLOG_DATA1
     - RO
     - 0x00000000
     - head record: [31:0] tag (0 for DESC_BUS and DESC_ECC, and for ABORTED of such a
       descriptor: a descriptor read with SLVERR or DECERR or an uncorrectable
       descriptor-buffer error cannot be trusted; the SQ index names it). No-job record: the
       core for a RAM with one instance per core, else 0.
   * - 0x40C
     - ERRLOG_DATA2
     - RO
     - 0x00000000
     - head record: [15:0] SQ index (0xFFFF: no job), [31:16] RAM address, slot or detail
   * - 0x410
     - ERRLOG_POP
     - WO
     - --
     - any write removes the head record (none if empty); a write with bit 8 set also clears
       the overflow flag
   * - 0x420 + 4r
     - CORR_CNT[r]
     - WC
     - 0x00000000
     - RAM id r = 0..6 (read buffer, descriptor buffer, context store, key store, node stacks,
       state-bank parity, midstate parity): [15:0] corrected events, [31:16] uncorrectable
       events; both saturate at 0xFFFF; any write clears both. Midstate: a corrected event is
       a reload of the midstate from the context store, an uncorrectable one a job ended
       STATE_PARITY by the midstate check (cluster page, Midstate check)
   * - 0x460
     - INJECT
     - RW
     - 0x00000000
     - [3:0] target RAM id, [4] double (flip bit a and bit b), [5] arm, [6] silent (VERIFY
       builds), [7] SHARE1 (MASKED_KECCAK builds: a ``RAM_KEY`` injection flips a bit of the
       slot's key share 1 instead of share 0; reads 0 and ignores writes in other builds),
       [9:8] core (engine RAMs with one instance per core). Arm clears when the target reports that the flip was
       written; a write in the same cycle wins. Held on both sides: the bus-domain copy arms
       ``RAM_RD_BUF`` and ``RAM_DESC_BUF``, the engine copy ``RAM_CTX``, ``RAM_KEY``, the
       state-bank parity of the core in [9:8] (``RAM_STATE_BANK``), the midstate store of that
       core (``RAM_MIDSTATE``) and the node stack of that core (``RAM_NODE_STACK``); a read
       returns the copy of the side that holds the target (see Forwarded ranges). Any other RAM
       id arms nothing. Both copies are the one register block ``hce_inj_regs`` (with
       SCRUB_CTRL), instantiated in each domain.
   * - 0x464
     - INJECT_BITS
     - RW
     - 0x00000000
     - [7:0] bit a, [15:8] bit b: code-word bit indexes. State bank (``RAM_STATE_BANK``): bit
       a = bank lane 0..24, bit b = data bit 0..63, flipped on the lane's next write. Midstate
       (``RAM_MIDSTATE``): bit a = midstate word 0..24 (SHA-2 M0..M7 are words 0..7, a
       Keccak midstate lane x + 5y is word x + 5y), bit b = data bit 0..63, flipped on the
       word's next write (a midstate restore); a flip into the half a SHA-224/256 write does
       not store is lost. For both, double also flips bit b ^ 32, so both parity groups (32-bit
       halves) of the lane or word fail
   * - 0x468
     - SCRUB_CTRL
     - RW
     - 0x01000000
     - [0] scrub enable, [31:16] scrub interval: clock cycles of the RAM's own clock between
       two scrub reads of one RAM (0 acts as 1). Held on both sides: the bus-domain copy drives
       the scrubbers of the descriptor buffer and the read reorder buffer (aclk), the engine
       copy those of the context store, the key store and every core's node stack (eclk).
       Not affected by the injection locks.
   * - 0x470
     - LOCK
     - W1S / RO
     - 0x00000300 with ``inj_en_i`` high (0x00000000 while it is low)
     - [0] INJ_LOCK, [1] KEY_CSR_LOCK: a write of 1 sets the bit, a write of 0 has no effect;
       both stay set until reset (either domain's reset, which resets the CSR block). [8]
       INJ_EN (RO): ``inj_en_i`` as synchronized into aclk. [9] (RO): injection allowed, INJ_EN
       and not INJ_LOCK. See Locks.
   * - 0x474
     - LOCK_CNT
     - WC
     - 0x00000000
     - [15:0] refused injection register writes, [31:16] refused CSR key operations; both
       saturate at 0xFFFF; any write clears both (refusals of that cycle are dropped).

Locks
-----

Error injection can flip bits in the key store and in the state of a running job, a fault
channel that a production part must close, and software must not replace keys that the SoC's
key manager provisions. Four controls (``FEAT_LOCKS``, FEATURE bit 22):

* ``inj_en_i`` (top-level input from the SoC's life-cycle controller, an asynchronous level
  driven by one of its flops; 1 = injection allowed). It is synchronized into each domain
  through ``hce_sync_2ff`` in ``hce_cdc``, whose reset value is 0, so after reset injection is
  locked until the synchronized input reads 1 (2 to 3 cycles of each clock). The testbench
  drives it high from time 0, so every injection test runs as in a development life cycle; the
  lock tests drive it low themselves.
* INJ_LOCK (LOCK[0]): set by software, sticky until reset.

While ``inj_en_i`` is low or INJ_LOCK is set, INJECT and INJECT_BITS read 0, writes of them
answer OKAY and change nothing (each is counted in LOCK_CNT[15:0] and sets ERR_CAUSE[5]), and
an armed injection is dropped: both copies of the injection registers (``hce_inj_regs``) return
to their reset values and their arm outputs fall. The bus-domain copy acts in the cycle its
synchronized ``inj_en_i`` falls or INJ_LOCK is written; the engine copy takes ``inj_en_i``
through its own synchronizer and INJ_LOCK through a second one, so it drops within 2 to 3 eclk
cycles of the input's fall (of INJ_LOCK's edge). An INJECT or INJECT_BITS write refused by the
bus-domain copy crosses to the engine with no byte strobes, so neither copy takes it; while the
bus-domain copy is locked, INJECT is read from it (0), never from the engine copy. When
``inj_en_i`` rises again nothing comes back: a dropped injection must be written again.
SCRUB_CTRL is not affected.

* SIDEBAND_ONLY (policy bit 1 of a key load, ``hce_key_policy_t.sideband_only``): the slot's
  key can be replaced only over the sideband port. A CSR load into a slot with the flag set is
  refused; a CSR zeroize of it runs (a key may always be erased), and the flag survives the
  zeroize, so a CSR load after it is still refused. The flag is set by any load with policy bit
  1 and cleared by a sideband load without it, or by reset.
* KEY_CSR_LOCK (LOCK[1]): set by software, sticky until reset; every CSR key load and zeroize
  is refused; sideband loads and zeroizes go on. While it is set, KEY_DATA writes are ignored
  (no key byte enters the staging register).

A refused key operation is decided by the key-load arbiter as the operation leaves the staging
register: the KEY_CTRL or KEY_ZEROIZE write itself answers OKAY (the refusal comes after its
response), the staging register is emptied (its key words cleared) and the operation never
reaches the key-load FIFO; KEY_STATUS does not change, LOCK_CNT[31:16] counts it and
ERR_CAUSE[6] is set. An operation that had already been offered to a full key-load FIFO when
KEY_CSR_LOCK was set is not refused. The arbiter holds the SIDEBAND_ONLY flags of the slots:
every key operation reaches the key store through it in order, so its flags are the key store's
view.

Recompute registers (build option VERIFY)
-----------------------------------------

``VERIFY_CTRL`` (0x4A0), ``VERIFY_TIMEOUT`` (0x4A4), QREG_CTRL bit 2 (queue VERIFY policy),
INJECT bit 6 (silent state-bank fault) and the engine registers ``VFY_FAULT_CNT`` (0x60 +
4c) and ``VFY_FAULT_LAST`` (0x70) are specified in :doc:`units/verify` (Registers). In a build
without the option (both shipped configurations) 0x4A0-0x4BC and the engine words 0x860-0x87C
are unmapped (SLVERR, read data 0), QREG_CTRL bit 2 and INJECT bit 6 read 0 and ignore writes,
and REG_FEATURE bit 20 (``FEAT_VERIFY``) reads 0.

Key registers
-------------

Keys are write-only. ``KEY_DATA``, ``KEY_CTRL`` and ``KEY_ZEROIZE`` fill one staging register in
the CSR block; it holds one operation until the key-load arbiter, which alternates between it and
the sideband key port, has passed it to the key-load FIFO towards the key store. While the staging
register holds an operation, writes to ``KEY_DATA``, ``KEY_CTRL`` and ``KEY_ZEROIZE`` wait (their
write response is delayed, later writes queue behind them; reads go on). An operation from
``KEY_CTRL``, ``KEY_ZEROIZE`` or the sideband port shows in no register until it has passed the
key-load FIFO and reached the key store; until then jobs use the old key. From then ``KEY_PENDING``
shows its slot (a job that holds or asks for the slot meanwhile ends KEY_ZEROIZED, or KEY_EMPTY
while the slot is empty) until the slot is written, once no job holds it (Key store page);
``KEY_STATUS`` then shows the result, later jobs use the new key (KEY_EMPTY after a zeroize), and a
session begun with the old key ends CTX_INVALID at its next part. Software relies on a key loaded
into an empty slot once the slot's ``KEY_STATUS`` bit is set, and on a zeroized key being gone once
the bit is clear. A reload of a valid slot leaves the ``KEY_STATUS`` bit set, and its
``KEY_PENDING`` bit may rise and fall between two reads: to know that a new key has replaced the
old one, software zeroizes the slot, waits for its ``KEY_STATUS`` bit to clear, then loads it and
waits for the bit to set.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - Offset
     - Name
     - Type
     - Reset
     - Fields
   * - 0x500 + 4w
     - KEY_DATA[w]
     - WO
     - 0x00000000
     - w = 0..15: key bytes 4w..4w+3 (byte 4w in bits 7:0). Never readable (reads 0).
   * - 0x540
     - KEY_CTRL
     - WO
     - --
     - [7:0] slot, [14:8] length in bytes (0..64; more is taken as 64), [23:16] policy
       (``hce_key_policy_t``: [2] HMAC SHA-224/256, [3] HMAC SHA-384/512 family, [4] KMAC128,
       [5] KMAC256; [1] SIDEBAND_ONLY, see Locks; [0] is set by the hardware for sideband loads
       and cleared for CSR loads),
       [31] commit. A write with commit stages the load in the key staging register, which
       offers it to the key-load FIFO; KEY_DATA is cleared when the load is taken. A commit
       naming a slot at or above ``NUM_KEYS`` answers SLVERR and stages nothing.
   * - 0x544
     - KEY_ZEROIZE
     - WO
     - --
     - [7:0] slot, [31] go. A write with go stages a zeroize of the slot in the same staging
       register (no key bits; the collected KEY_DATA words stay). A slot at or above
       ``NUM_KEYS`` answers SLVERR and stages nothing.
   * - 0x548
     - KEY_STATUS
     - FWD
     - --
     - [15:0] slot valid: the slot holds a key (bits of absent slots 0)
   * - 0x54C
     - KEY_PENDING
     - FWD
     - --
     - [15:0] a load or zeroize of the slot has reached the key store and waits for the jobs
       that hold the slot, or is being written
   * - 0x580
     - CTX_INVALIDATE
     - FWD
     - --
     - [7:0] slot, [31] go
   * - 0x584
     - CTX_VALID_LO
     - FWD
     - --
     - context slot valid bits 31:0
   * - 0x588
     - CTX_VALID_HI
     - FWD
     - --
     - context slot valid bits 63:32

The forwarded registers and the engine window (0x800 and above) are defined by the
engine-domain register block (Engine front end page, Engine registers); the CSR block only
carries the accesses. Among them ``TREE_LIMIT`` (``0x828``, RW, reset 0): byte c is the
node-stack limit of core c's TREE jobs (0: no register limit; the job's limit is the smallest
non-zero of the descriptor's stack_limit, this byte and ``TREE_STACK_ENTRIES``, and at least 2).
``KEY_STATUS`` and ``KEY_PENDING`` read the key store's slot valid and pending bits (writes
ignored, OKAY). ``CTX_INVALIDATE`` (write with [31] set: the context store
invalidates slot [7:0]; a slot at or above ``NUM_CONTEXTS`` answers SLVERR and does nothing;
reads 0) and ``CTX_VALID_LO``/``CTX_VALID_HI`` (the store's slot valid bits; bits of slots at
or above ``NUM_CONTEXTS`` read 0; writes ignored, OKAY) are answered by the engine registers.

Idle clock gating (engine registers, FEATURE bit 21): each cluster's eclk is gated while the
cluster is idle (the cluster page, Idle clock gating).

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x880
     - CG_CTRL
     - RW
     - 0
     - [0] disable: no cluster clock is gated; [31:1] read 0
   * - 0x884 + 4c (c = 0..3)
     - CG_GATED
     - RO, write clears
     - 0
     - eclk cycles in which core c's clock was gated (32 bits, wraps); a write clears it (a gated
       cycle in the clearing cycle counts as the first); the counters of absent cores read 0

Masked Keccak (engine registers, FEATURE bit 18; in a build without MASKED_KECCAK they read 0
and ignore writes): the entropy input and the cores' PRNGs (the masking page, Entropy input
and registers).

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x840
     - ENT_STATUS
     - RO
     - 0
     - per core c: [4c] seeded (the core's first seed is loaded), [4c+1] reseed pending
       (seeded and asking for a new seed), [4c+2] a masked round or permutation start waits
       for the PRNG; the bits of absent cores read 0
   * - 0x844
     - ENT_WAITS
     - RO, write clears
     - 0
     - core-cycles (eclk) in which a masked round or start waited for the PRNG, summed over the
       cores, saturating at 2^32 - 1; a write clears it (the waits of the clearing cycle count
       as the first)
   * - 0x848
     - ENT_TIMEOUT
     - RW
     - 0
     - eclk cycles a masked job may wait for the PRNG over its whole run; at expiry the job ends
       ENTROPY_TIMEOUT (0x11) with no output and ERR_CAUSE[3] is set; 0: no time-out (the job
       waits until seeds come)
   * - 0x84C
     - RESEED_PERMS
     - RW
     - 0
     - [15:0] masked permutations per seed: after that many permutation starts a core asks for
       a new seed and starts no masked permutation until it is loaded; 0: never reseed;
       [31:16] read 0
   * - 0x850
     - ENT_REPEAT
     - RO, write clears
     - 0
     - seed words equal to the word before them (per core), saturating; each also sets
       ERR_CAUSE[3]

The engine block at ``ENG_REG_BASE`` spans 0x800 to 0x8FF; an offset in it that names no
register answers SLVERR.

Error log
---------

The log holds one record per event; no event is folded into another. Records are written for:

* every completion record with a status other than OK, from the completion writer (the job's
  status, queue, SQ index and tag; the RAM id of an ECC or parity status, ``RAM_NONE`` for an
  error that is not a RAM error; the detail);
* every uncorrectable word that a scrubber finds and that no job reads (a no-job record),
  written when the word's content ends unread (a user write replaces it, or a later scrub
  read finds it no longer live: its context or key slot invalidated, its node-stack entry
  freed): status the RAM's ECC status (``DATA_ECC`` read buffer,
  ``DESC_ECC`` descriptor buffer, ``CTX_ECC`` context store, ``KEY_ECC`` key store,
  ``STACK_ECC`` node stack), the RAM id, the word address (the descriptor buffer: the slot's
  first word, slot x BEATS), SQ index 0xFFFF, queue 0, tag the core for a per-core RAM, else 0.

An uncorrectable error found by a job's own read (read-buffer poison, descriptor-buffer error,
context restore, two-group state-bank parity) makes no record of its own: the job's completion
record is its record, so such an error gives exactly one record. Corrected errors make no
record; they are counted in CORR_CNT. With scrubbing enabled, a double-bit word that the
scrubber reads before a job reads it still gives one record: the scrubber holds its find
(one per RAM) and drops it when a job reads the word, so the job's completion record (its
status, queue, SQ index, tag, the RAM id and the detail: the context slot for CTX_ECC, the
buffer slot for DESC_ECC) is the word's only record; the no-job record above is written only
if no job reads the word. In the read and descriptor buffers a word stays live from its write
until its slot is written again, so a find there is reported only when its slot is next
written: a descriptor dropped by a queue disable is reported at the next prefetch into its
slot, and while its find is held that buffer's later finds wait. A second double-bit word that
a scrubber finds while it holds one is left for a later pass, and gives no record if it is
rewritten, or its slot invalidated, zeroized or freed, before then; it is counted in
UNCORR_CNT, which counts every uncorrectable read (the scrubber's on each pass and the job's). A
record that finds the log full is dropped and counted in ERRLOG_STATUS; records from the
completion writer are never back-pressured.

Inline stream registers (INLINE_EN = 1)
---------------------------------------

Registers of the AXI4-Stream inline path (:doc:`units/inline`), in the CSR block's
``hce_csr_inl`` in a build with ``INLINE_EN`` = 1, where FEATURE bit 19 (FEAT_INLINE) reads 1.
With ``INLINE_EN`` = 0, as in both shipped configurations, every offset below answers SLVERR
like any unmapped offset, and FEAT_INLINE reads 0. Offsets 0x4E0 to 0x4FC stay unmapped. A
write to INL_STATUS, INL_FREE or INL_RING_IDX answers SLVERR and changes nothing; the counters
(WC) are cleared by any write. Inline error-log records: status, bound queue (0 for
STREAM_TID), RAM id 7 (``RAM_PKT_BUF``), no-job flag set (SQ index 0xFFFF), the packet index
in DATA1 (tag) and the TID in DATA2 [31:16]; ERR_CAUSE bit 7 (ERR_CAUSE_STREAM) for STREAM_TID
and PACKET_TOO_LONG records, bit 0 for the others. Until the job path is built
(:doc:`units/inline`, State of the implementation) INL_RING_IDX reads 0 and PRF_CTRL[0]
reads 1 at once (the string cache is not built).

Global registers, ``0x4C0`` to ``0x4DC``:

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - Offset
     - Name
     - Type
     - Reset
     - Fields
   * - 0x4C0
     - INL_CTRL
     - RW
     - 0x00000000
     - [0] enable: s_axis_tready may rise; [1] flush: write 1 to start, reads 1 until the
       flush is done (writing 0 has no effect)
   * - 0x4C4
     - INL_STATUS
     - RO
     - 0x00000002
     - [0] flush busy, [1] idle (no packet in the table), [15:8] packets in the table
   * - 0x4C8
     - INL_FREE
     - RO
     - buffer bytes
     - free buffer bytes (DEPTH minus used words, times BB)
   * - 0x4CC
     - INL_PKT_CNT
     - WC
     - 0x00000000
     - packets received (wraps)
   * - 0x4D0
     - INL_ERR_CNT
     - WC
     - 0x00000000
     - [15:0] STREAM_TID packets, [31:16] PACKET_TOO_LONG packets (each saturates)
   * - 0x4D4
     - INL_POISON_CNT
     - WC
     - 0x00000000
     - packets that left with a poisoned beat (saturates)
   * - 0x4D8
     - INL_RING_SEL
     - RW
     - 0x00000000
     - [3:0] profile whose digest-ring index INL_RING_IDX reads
   * - 0x4DC
     - INL_RING_IDX
     - RO
     - 0x00000000
     - [15:0] next digest-ring index of the selected profile

Profiles, ``0x600 + 32 * p`` for p = 0..15 (words at +0x00 to +0x1C). All RW, reset 0; writes
to an enabled profile other than clearing CTRL[0] are ignored.

.. list-table::
   :header-rows: 1
   :widths: 10 18 72

   * - Word
     - Name
     - Fields
   * - +0x00
     - PRF_CTRL
     - [0] enable (reads 1 once the string-cache read is done), [1] mode (0 APPEND, 1 RECORD),
       [3:2] op (0 HASH, 1 HMAC, 2 KMAC), [7:4] alg (``hce_alg_e``), [10:8] bound queue,
       [23:16] key slot, [31:24] WRR weight (0 reads as 1)
   * - +0x04
     - PRF_OUT_LEN
     - [15:0] output length in bytes (0: the algorithm's default)
   * - +0x08
     - PRF_MAX_LEN
     - maximum packet length in hashed bytes
   * - +0x0C
     - PRF_AUX_LO
     - auxiliary (string) pointer, bits 31:0
   * - +0x10
     - PRF_AUX_HI
     - [15:0] pointer bits 47:32, [31:16] aux_len0 (cSHAKE N, KMAC S)
   * - +0x14
     - PRF_LEN1
     - [15:0] aux_len1 (cSHAKE S), [31:16] RECORD slot size in bytes
   * - +0x18
     - PRF_RING_LO
     - RECORD digest-ring base, bits 31:0
   * - +0x1C
     - PRF_RING_HI
     - [15:0] base bits 47:32, [31:16] slot count (0 reads as 1)

No engine-domain registers are used (``EREG`` 0xA0 to 0xBC stay reserved). The packet buffer's
correctable and uncorrectable counts are the RAS counters of RAM id 7 (``RAM_PKT_BUF``), its
injection and scrubbing the INJECT and SCRUB_CTRL registers.
