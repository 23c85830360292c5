Architecture
============

Abacus-HCE is a hash and MAC offload engine. Software places 64-byte descriptors in submission
rings in memory and rings a doorbell; the engine fetches the descriptors, reads the messages over
its AXI4 manager port, hashes them on up to four unified SHA-2/Keccak cores, writes the digests
and a 16-byte completion record per job, and raises the completion queue's interrupt.

This page refines the binding architecture of the block. It drops no feature and loosens no
figure of the customer requirements; where it adds detail, the detail is marked as this
specification's choice.

Block diagram
-------------

::

        AXI4-Lite (CSRs)        key sideband            AXI4 manager (128/64-bit, 6-bit IDs)
              |                      |                         ^
   aclk  +----v-----+                |          +--------------+---------------+
   ------| CSR block|<-- RAS log, counters,     |         AXI port mux         |
         | + RAS    |    injection, interrupts  +--^--------^--------^------^--+
         +-+---+----+                |             |        |        |      |
           |   | queue config        |        desc reads  data reads |  data + record writes
           |   v                     |             |        |        |      |
           | +------------------+    |             |   +----+-----+  |  +---+-------------+
           | |  Queue manager   |----+-------------+   | Read DMA |  |  | Write DMA and   |
           | |  8 SQ/CQ rings,  |    |                 | reorder  |  |  | completion      |
           | |  WRR, prefetch 4 |    |                 | buffer   |  |  | writer, job     |
           | +--------+---------+    |                 +----+-----+  |  | table           |
           |          | job          |                      | per    |  +--------^--------+
   ========|==========|==============|======================|stream==|===========|==========
   async   | CSR req/rsp  job FIFO  key-load FIFO  read-cmd FIFO  read-data FIFOs  output FIFO
   FIFOs   |          |              |                 ^            |              |
   ========|==========|==============|=================|============|==============|==========
   eclk  +-v-------+  |              |                 |            |              |
         | engine  |  v              v            +----+----+       |       +------+------+
         | regs    | +----------------------+     | read-cmd|       |       | output      |
         +---------+ | Dispatcher, window   |     | arbiter |       |       | arbiter     |
                     +----------+-----------+     +----^----+       |       +------^------+
                                | core jobs            |            |              |
                 +--------------v----------------------+------------v--------------+-----+
                 | core cluster x NUM_CORES:  sequencer -> padding -> unified core ->     |
                 |                            squeeze and output                         |
                 +-----------------------------------------------------------------------+

Clock domains and resets
------------------------

==========  ============================================  ===================================
Domain      Units                                         Reference clock
==========  ============================================  ===================================
aclk        CSR block with RAS log and interrupts, queue  500 MHz (2.0 ns) at the ASAP7 slow
            manager, read DMA and reorder buffer, write   corner
            DMA, completion writer, AXI port mux
eclk        dispatcher, read-command arbiter, output      400 MHz (2.5 ns) at the ASAP7 slow
            arbiter, core clusters, engine registers      corner
==========  ============================================  ===================================

``aresetn`` and ``eresetn`` are active low. Each is asserted asynchronously and released
synchronously in its own domain by ``hce_rst_sync``. Both domain resets are formed from *both*
reset inputs, so a domain stays in reset while either input is low and both sides of every
crossing leave reset together. A reset under traffic discards every job in flight, writes no
completion record for them, and the engine comes back idle with every queue disabled.

Crossings
---------

Every signal that crosses between aclk and eclk goes through one of the cells below; no other
signal crosses.

=========================  =========  =====================================  ================
Crossing                   Direction  Payload                                Cell
=========================  =========  =====================================  ================
engine command FIFO        a -> e     ``hce_eng_cmd_t``: a job, or a queue   hce_async_fifo
                                      abort (aborts are ordered behind the
                                      jobs they end)
read-command FIFO          e -> a     ``hce_rd_cmd_t``                       hce_async_fifo
read-data FIFO, one per    a -> e     ``hce_rd_meta_t`` + AXI data           hce_async_fifo
stream (core, lane)
output FIFO                e -> a     ``hce_out_word_t``                     hce_async_fifo
CSR request                a -> e     ``hce_csr_req_t``                      hce_req_ack_sync
CSR response               e -> a     ``hce_csr_rsp_t``                      hce_req_ack_sync
RAS event FIFO             e -> a     ``hce_ras_evt_t``                      hce_async_fifo
key-load FIFO              a -> e     ``hce_key_load_t``: a key load or      hce_async_fifo
                                      zeroize
=========================  =========  =====================================  ================

The key-load FIFO carries to the key store the operations that the key-load arbiter
(``hce_key_load_arb``, aclk) takes round robin from the CSR staging register and the sideband
port (see :doc:`integration`).

The read-data crossing is one FIFO per stream rather than one per core: the padding unit of a
dual-lane core consumes its two lanes independently, and a shared FIFO would let a stalled lane
block the other (head-of-line blocking, and a deadlock when the stalled lane waits for the
block of the other lane). This is the specification's refinement of "read-data FIFO per core".

Configurations
--------------

==================================  ==================  ==================
Parameter                           Datacenter-RoT      Secure-boot
==================================  ==================  ==================
NUM_CORES                           4                   1
NUM_QUEUES                          8                   2
NUM_CONTEXTS                        64                  4
NUM_KEYS                            16                  2
AXI_DATA_W                          128                 64
AXI_ID_W (fixed)                    6                   6
RD_OUTSTANDING (16-beat bursts)     16                  2
RD_BUF_BYTES                        4096                512
WR_OUTSTANDING                      8                   2
PREFETCH_PER_QUEUE                  4                   4
TREE_STACK_ENTRIES per core         64                  64
DISPATCH_WINDOW                     16                  4
==================================  ==================  ==================

``hce_top`` defaults to Datacenter-RoT; ``rtl/cfg/secure_boot.f`` holds the overrides. Every
parameter is checked at elaboration. The package ``hce_pkg`` fixes ``ADDR_W`` = 48 (descriptor
address bits above bit 47 must be zero).

Job flow
--------

1. Software writes descriptors into an SQ ring and writes the new tail to the queue's
   ``SQ_TAIL`` doorbell.
2. The queue manager prefetches up to four descriptors per queue, as one burst where the ring is
   contiguous, into its SECDED descriptor buffer; it decodes and validates them.
3. Weighted round-robin picks among queues that are enabled and not halted, hold a valid
   descriptor and a free CQ reservation and, for a FENCE descriptor, have no job in flight.
   The job takes a job id from a free list of DISPATCH_WINDOW ids (the engine's job window
   credit) and crosses to the engine in the job FIFO; its queue, SQ index, tag and destination
   go into the completion writer's job table under that id.
4. The dispatcher assigns the job to a free core (lane pairing of two SHA-224/256 jobs on one
   core follows; context affinity keeps session jobs on the core that holds their context).
5. The cluster's sequencer issues read commands (auxiliary buffer first, then source); the read
   DMA splits them into 16-beat bursts against free reorder-buffer slots, realigns the bytes and
   releases them in order per stream.
6. Padding and framing fill the core's block buffer while the previous block's rounds run. The
   unified core compresses or permutes; the squeeze unit truncates, squeezes further rate blocks
   for XOF output and converts byte order.
7. The output arbiter passes whole bursts of output words, then the job's STATUS word, to the
   output FIFO. The write DMA writes the output with byte strobes, counts BRESPs per job, and the
   completion writer writes the record only after every data BRESP. After the record's BRESP the
   CQ tail advances, the job id returns to the free list and, if requested, the CQ interrupt
   rises.

Inline stream path
------------------

With ``INLINE_EN`` = 1 (a build option, off in both shipped configurations) the aclk-domain
inline unit takes AXI4-Stream packets into a SECDED packet buffer, offers each packet as a job
to the queue manager's arbitration beside the queues, serves the job's read stream from the
buffer through the read-data crossings, and forwards the packets on a manager stream with the
digest appended (APPEND) or cut-through with the digest and a completion record written to
memory (RECORD). See :doc:`units/inline`, which also lists what of it is built.

Ordering rules
--------------

* Jobs of one queue start in SQ order and may complete out of order. The completion record
  carries the tag and SQ index so software can match it.
* A FENCE job starts only after every earlier job of its queue has completed.
* Jobs on one context run in SQ order, one at a time, across all queues.
* A completion record is written only after every data write of its job has its BRESP; the CQ
  tail moves and the interrupt rises only after the record's own BRESP.
* A queue launches a job only when it holds a CQ reservation, so a completion never waits for
  ring space and no queue blocks another.

RAS: errors and error-log records
---------------------------------

Every internal RAM (read reorder buffer, descriptor buffer, context store, key store, node
stacks) has SECDED with a one- or two-bit injection point and a background scrubber
(``hce_scrub_ctl``, :doc:`units/common`). A single-bit error is corrected in the read path and
counted per RAM; the scrubber writes the corrected word back. A double-bit error ends the job
that reads it with the RAM's ECC status (DATA_ECC, DESC_ECC, CTX_ECC, KEY_ECC, STACK_ECC) and
the queue's policy; the context and key stores invalidate the slot.

One error-log record per uncorrectable word (registers page, Error log): the completion
record of the job that reads it is that record. A scrubber that finds the word first holds the
find and writes no record while a job may still read the word; it drops the find when a job
reads the word (the job's record is the one), and writes a no-job record (status the RAM's
ECC status, the RAM id, the word address, SQ index 0xFFFF) only when the word's content ends
unread: a user write replaces it, or a later scrub read finds it no longer live (a read or
descriptor buffer word stays live until its slot is written again). A word that a
job has read as uncorrectable is not reported by the scrubber afterwards (the last such word
per RAM is remembered until it is rewritten). Each scrubber holds one find; a second
uncorrectable word found meanwhile waits for a later pass, and gives no record if it is
rewritten, or its slot invalidated, zeroized or freed, before then. Every
uncorrectable read (a job's or a scrubber's) is counted in the RAM's uncorrectable counter at
once.

Performance budget
------------------

Targets at Datacenter-RoT (binding figures of the requirements):

==========================================================  ==============================
Target                                                      Figure
==========================================================  ==============================
SHA-512, 4 KiB messages                                     <= 88 eclk per 1024-bit block
                                                            per core
SHA-256 dual-lane, two eligible jobs queued                 <= 72 eclk per two 512-bit
                                                            blocks per core
SHAKE256                                                    <= 28 eclk per 1088-bit block
                                                            per core
Four concurrent SHAKE256 4 KiB jobs, 100-cycle memory       read data valid on >= 75% of
                                                            aclk cycles
64-byte SHA-256, idle engine, 20-cycle memory               <= 320 aclk, doorbell to
                                                            completion record
16 SHA-256 chains of 15 steps, cached midstate              <= 2,500 eclk
==========================================================  ==============================

Timing rules: per eclk stage at most one 64-bit carry-propagate adder after a carry-save tree;
per aclk stage no wide adder beyond pointer arithmetic; RAM read data, ECC correction and wide
multiplexers are registered at unit boundaries. Measured figures, each with the make target
that measured it, are in the README.

Build options
-------------

- SHA2_ROUNDS_PER_CYCLE = 2 (configuration ``datacenter_rot_2r``): two SHA-2 rounds per cycle
  in the unified core (:doc:`units/core`).
- MASKED_KECCAK = 1 (configuration ``datacenter_rot_masked``): a first-order masked Keccak
  datapath: a second 25 x 64 share bank and a second block-buffer share beside the state bank,
  theta, rho, pi and iota per share, chi as a domain-oriented masked AND with a register stage
  (a masked round takes two eclk, a block 50 eclk against the option's 80), 1,600 fresh bits per
  round from a Trivium-based PRNG per core, seeded from an entropy input port in aclk; a masked
  job waits for entropy and never falls back to unmasked. Its specification, with what this
  release builds and what it does not, is :doc:`units/masking`.
