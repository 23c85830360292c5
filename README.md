# Abacus-HCE

Abacus-HCE is a hash offload engine in SystemVerilog for security subsystems: SHA-2, SHA-3,
SHAKE and cSHAKE on up to four unified SHA-2/Keccak cores, fed by descriptor queues in memory
over a 128-bit (or 64-bit) AXI4 manager and programmed over an AXI4-Lite subordinate. This
README lists only what runs on main; the specification in `doc/` (reStructuredText, start at
`doc/index.rst`) describes the whole block, including the parts listed under known issues.

## Block diagram

```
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
         | |  WRR, prefetch 4 |    |                 | buffer   |  |  | writer          |
         | +--------+---------+    |                 +----+-----+  |  +--------^--------+
         |          | job          |                      | per    |           |
 ========|==========|==============|======================|stream==|===========|==========
 async   | CSR req/rsp  job FIFO   (key-load FIFO)  read-cmd FIFO  read-data FIFOs  output FIFO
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
```

## Features on main

- Twelve fixed-output modes: SHA-224, SHA-256, SHA-384, SHA-512, SHA-512/224, SHA-512/256,
  SHA3-224, SHA3-256, SHA3-384, SHA3-512, SHAKE128 and SHAKE256 at their default lengths;
  SHAKE128/256 and cSHAKE128/256 with any output length (re-permutation overlapped with the
  output drain).
- Unified core per cluster: one 25x64-bit state bank with two parity bits per lane, a 21x64
  block buffer filled during the rounds, SHA-2 one round per cycle with carry-save trees and
  adders split at bit 32 (two SHA-224/256 lanes in lockstep), Keccak-f[1600] one round per
  cycle, one constant ROM, chaining update on a serial load path.
- Padding and framing unit: Merkle-Damgard padding with the 128-bit length, sponge padding with
  the domain suffix, SP 800-185 left_encode, right_encode, encode_string and bytepad; any byte
  count and start offset; both lanes of a dual-lane pair with independent counters.
- Queue manager: up to 8 SQ/CQ rings in memory, doorbells, weighted round-robin, prefetch of 4
  descriptors per queue into a SECDED buffer, validation (DESC_INVALID), CQ slot reserved
  before launch, phase bit, per-queue enable, halt-or-continue policy, restart and abort.
- Read DMA: up to 16 outstanding 16-beat INCR bursts against free reorder-buffer slots (SECDED
  RAM, slot index in ARID), out-of-order data, in-order release per stream, realignment,
  per-stream credits, poison on SLVERR, DECERR or a double-bit buffer error.
- Write DMA and completion writer: byte strobes for unaligned destinations, 4 KiB splits, up to
  8 outstanding writes, completion record only after every data BRESP, CQ tail and interrupt
  after the record's BRESP; AXI port mux with whole-burst W arbitration.
- CSR block (AXI4-Lite, back-to-back accesses), interrupt raw/status/mask per CQ and an error
  interrupt, RAS error log, correctable counters and SECDED injection registers.
- aclk/eclk crossings through Gray-pointer asynchronous FIFOs and request/acknowledge
  handshakes; reset of either domain holds both sides of every crossing in reset.
- `sw/`: register and descriptor headers and a bare-metal C driver with a host test.

## Configurations

| parameter | Datacenter-RoT (`rtl/cfg/datacenter_rot.f`) | Secure-boot (`rtl/cfg/secure_boot.f`) |
|---|---|---|
| cores | 4 | 1 |
| queues | 8 | 2 |
| AXI data width | 128 | 64 |
| outstanding reads / read buffer | 16 / 4 KiB | 2 / 512 bytes |
| outstanding writes | 8 | 2 |
| dispatcher window | 16 | 4 |
| contexts / key slots (parameters; stores not built) | 64 / 16 | 4 / 2 |

## Build and test

The test command is `make ci` (lint, test, elab). `bash .ci/run` installs the Python packages
of `dv/requirements.txt` into `.venv` and runs `make ci`; it needs Verilator, slang, Yosys with
read_slang, Verible and gcc on PATH. Other targets: `make lint`, `make test`, `make elab`,
`make synth-core` (one core cluster, Yosys for ASAP7 and OpenSTA, needs `FLOW_HOME` with the
ASAP7 platform), `make -C dv/unit/<unit>` for one unit testbench, `make -C dv/top` for the
top-level pyuvm tests (`CFG=secure_boot` for the small configuration).

## Measured results

Measured in simulation (Verilator) or by synthesis before placement; each figure names the
make target that measured it. Targets are the requirements' figures at Datacenter-RoT.

| figure | target | measured | make target |
|---|---|---|---|
| SHA-512, eclk per 1024-bit block, 4 KiB messages | <= 88 | 84.0 | `make -C dv/unit/cluster perf` |
| dual-lane SHA-256, eclk per two 512-bit blocks, 4 KiB messages | <= 72 | 68.05 | `make -C dv/unit/cluster perf` |
| SHAKE256, eclk per 1088-bit block, 4 KiB messages | <= 28 | 24.0 | `make -C dv/unit/cluster perf` |
| 64-byte SHA-256 on an idle engine, 20-cycle memory, aclk from doorbell to the completion record's BRESP | <= 320 | 309 (Secure-boot: 316) | `make -C dv/top perf` |
| aclk cycles with valid read data, four SHAKE256 4 KiB jobs, 100-cycle memory | >= 75 % | 100 % over the data phase (91.1 % from the first AR) | `make -C dv/top perf` |
| one core cluster, ASAP7 slow corner, eclk 400 MHz: worst setup slack / cells | >= 0 ps | +421 ps / 69,357 cells | `make synth-core` |
| queue manager (8 queues), ASAP7 slow corner, aclk 500 MHz: worst setup slack / cells | >= 0 ps | +317 ps / 123,690 cells | `make synth-qm` |

The throughput figures are the mean interval between block starts over every block of a 4 KiB
job in the cluster unit testbench (the core unit testbench, `make -C dv/unit/core perf`, gives
the same 84 / 68 / 24). The dual-lane figure is measured on one cluster: the dispatcher does
not pair jobs yet (see known issues). Synthesis is Yosys with the slang frontend and `-noabc`
into the ASAP7 cells, timed with OpenSTA before placement (ideal clocks, no wire load, data
pins only); no placement, routing or fast-corner run was made.

## Known issues

Tests that fail on main are listed in `dv/known_failures.txt`; they stay in the suite and
do not fail `make ci`.

Not built yet (descriptors that need them complete `UNSUPPORTED`, with no read and no write):
- HMAC, KMAC, CHAIN and TREE operations; the chain and tree sequencer, node stacks and spill.
- Multi-part sessions and the context store (any flags other than a one-shot job, SQUEEZE).
- Key store: the sideband key port holds `key_ready_o` at 0 and CSR key loads are discarded;
  key policy, zeroization and KEY_* statuses are specified only.
- RAS scrubbing and the engine-domain injection path: injection into the state-bank parity
  is not connected at the top level (an armed engine-domain injection never fires).
- Dispatcher lane pairing, context affinity and the retry of a job after a single-group
  state-bank parity error: every job runs on lane 0 of a core at the top level, so the
  dual-lane figure is measured in the cluster unit testbench only; a single-group parity error
  ends the job STATE_PARITY while the RAS counter counts it as corrected.

Measured misses and weaknesses:
- Reset of the engine domain alone (`eresetn`): the AXI4 manager port registers and the port
  guard of the AXI port mux follow `aresetn` only and drain the transactions outstanding at the
  reset (`test_ereset_port`). At the aclk edge where the internal reset asserts, the port
  registers sample client signals that the asynchronous reset is changing (a reset-domain
  crossing with the rest of that cycle to resolve); an AW granted but not yet offered at that
  edge is still sent, with strobe-less W beats. The AXI4-Lite port is not guarded: an
  AXI4-Lite transaction open at an engine-only reset is dropped.
- The per-queue STATUS "no job in flight" does not count direct completions (DESC_INVALID,
  DESC_BUS, DESC_ECC, ABORTED before launch) still in the queue manager's launch stage, so
  software that re-enables a queue as soon as STATUS shows idle could see such a record land
  in the new ring.
- Error-log records of errors that are not RAM errors name the read buffer as their RAM; a
  failed completion-record write logs WRITE_BUS and loses the job's own error status.
- RAS events that wait in the engine's event collector are counted but keep only the lane
  address of the latest one.
- The completion writer writes one record per queue at a time (its slot is the CQ tail, which
  moves on the record's BRESP); a busy queue's completions can delay other queues'.
- Weighted round-robin: exact per round of sum-of-weights launches in the queue-manager unit
  test; at the top level (`test_wrr_share`) the shares are within the test's tolerance only
  (a weight-8 queue received about 16 % fewer launches than its share over the measured
  window; the cause was not analysed). A queue with credit that waits for its next descriptor
  holds the round open, so the launch stage can idle for up to one descriptor read.
- State-bank parity: two groups hit in different cycles of one job are reported as one group;
  when both job lanes report in the same cycle only lane 0's bank lane is in the event address.
- Cluster testbench gaps: no committed test injects a state-bank parity flip that is only
  found when the digest is copied for output (checked once with a scratch test), and the
  scoreboard treats DATA before a STATE_PARITY status as an error, which is stricter than the
  specification for a parity error on a later XOF output chunk.
- The complete cluster length sweep (every length within 9 bytes of every block or rate
  boundary up to 8 KiB in every mode, `make -C dv/unit/cluster sweep`, about three hours) is
  not in CI; CI runs a deterministic sample of it, and the sweep to 2 KiB passed once.
- Timing: only one core cluster and the queue manager have make targets; the other aclk units
  were synthesized once each with `syn/synth_unit.sh` (all met 2.0 ns before placement) and
  the whole top level was not synthesized. No placement, routing, fast corner or hold-after-CTS
  figures exist.
- Later sign-off targets of the requirements are not in the build yet: coverage (90 % lines
  and branches and the test plan's cover points), formal in CI (`make formal` proves the
  arbiters, synchronous FIFO and credit counter but is not part of `make ci`), the 30 mutants,
  `make pnr` and `make synth` of the main configuration.
- Documentation is reStructuredText checked with docutils; no Sphinx build was run.
