# Abacus-HCE

Abacus-HCE is a hash and MAC offload engine in SystemVerilog for security subsystems: SHA-2,
SHA-3, SHAKE, cSHAKE, HMAC-SHA2, KMAC and KMACXOF, one-shot or as multi-part sessions with saved
contexts, CHAIN and TREE jobs for hash-based signatures, on up to four unified SHA-2/Keccak
cores with dual-lane SHA-256, fed by descriptor queues in memory over a 128-bit (or 64-bit)
AXI4 manager, programmed over an AXI4-Lite subordinate, with write-only key slots loaded over
the CSRs or a sideband port. This README lists only what runs on main; the specification in
`doc/` (reStructuredText, start at `doc/index.rst`) describes the whole block, including the
parts listed under known issues.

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
 async   | CSR req/rsp  job FIFO   key-load FIFO    read-cmd FIFO  read-data FIFOs  output FIFO
 FIFOs   |          |              |                 ^            |              |
 ========|==========|==============|=================|============|==============|==========
 eclk  +-v-------+  |              |                 |            |              |
       | engine  |  v              key store    +----+----+       |       +------+------+
       | regs    | +----------------------+     | read-cmd|       |       | output      |
       +---------+ | Dispatcher, window   |     | arbiter |       |       | arbiter     |
                   +----------+-----------+     +----^----+       |       +------^------+
                              | core jobs            |            |              |
               +--------------v----------------------+------------v--------------+-----+
               | core cluster x NUM_CORES:  sequencer -> padding -> unified core ->     |
               |                            squeeze and output; save/restore engine;   |
               |                            chain and tree sequencers, node stack      |
               +------------------+------------------+-----------------------------+---+
                                  | one port per cluster                 | one port per cluster
                 +----------------v-----------------+   +----------------v-----------------+
                 | context store (SECDED, scrubbed) |   | key store (SECDED, scrubbed)     |
                 +----------------------------------+   +----------------------------------+
```

## Features on main

- Twelve fixed-output modes: SHA-224, SHA-256, SHA-384, SHA-512, SHA-512/224, SHA-512/256,
  SHA3-224, SHA3-256, SHA3-384, SHA3-512, SHAKE128 and SHAKE256 at their default lengths;
  SHAKE128/256 and cSHAKE128/256 with any output length (re-permutation overlapped with the
  output drain).
- Multi-part sessions (first, update, last, squeeze) for every algorithm with any chunk size:
  the SHA-2 chaining state or the 1600-bit Keccak state, the 128-bit byte count, the
  partial-block bytes and the squeeze position are saved to and restored from the context
  store; a completed part's context is always in the store; CTX_INVALID and CTX_ECC statuses.
  Each core keeps its last saved context resident, and the dispatcher sends the next part of
  that session to it (no restore).
- Context store: NUM_CONTEXTS slots of 64 words in one SECDED 1R1W RAM, word-by-word round
  robin between the clusters on each port (a save and a restore run at once), slot valid bits,
  invalidation by software or by an uncorrectable word; after reset the RAM is zeroed slot by
  slot beside the traffic (a read of a slot not yet swept answers zero, a write waits for its
  slot), so requests are taken from the first cycles.
- Dispatcher: job window with per-queue SQ start order and per-context serialization (jobs that
  only read a context, CHAIN and TREE midstates, share it); dual-lane
  pairing of SHA-224/256 jobs (a free lane beside a running SHA-224/256 job is taken first and
  refilled at once), unpairing on abort, poison, parity or uneven length with the partner
  unaffected, a pair hold so a job that needs a whole core is not starved; a job whose lane saw
  one state-bank parity group is retried once from its start (output rewound in the write DMA,
  no record for the first attempt, counted as corrected when the retry issues).
- Unified core per cluster: one 25x64-bit state bank with two parity bits per lane, a 21x64
  block buffer filled during the rounds, SHA-2 one round per cycle with carry-save trees and
  adders split at bit 32 (two SHA-224/256 lanes in lockstep), Keccak-f[1600] one round per
  cycle, one constant ROM, chaining update on a serial load path.
- Padding and framing unit: Merkle-Damgard padding with the 128-bit length, sponge padding with
  the domain suffix, SP 800-185 left_encode, right_encode, encode_string and bytepad, the HMAC
  ipad and opad blocks and the KMAC prefixes from the key store and right_encode(L) after the
  message; any byte count and start offset; both lanes of a dual-lane pair with independent
  counters.
- Queue manager: up to 8 SQ/CQ rings in memory, doorbells, work-conserving weighted
  round-robin (a queue without an eligible descriptor never holds a round; unused credit is
  dropped), prefetch of 4 descriptors per queue into a SECDED buffer,
  validation (DESC_INVALID), CQ slot reserved before launch, phase bit, per-queue enable,
  halt-or-continue policy, restart and abort.
- Read DMA: up to 16 outstanding 16-beat INCR bursts against free reorder-buffer slots (SECDED
  RAM, slot index in ARID), out-of-order data, in-order release per stream, realignment,
  per-stream credits, poison on SLVERR, DECERR or a double-bit buffer error.
- Write DMA and completion writer: byte strobes for unaligned destinations, 4 KiB splits, up to
  8 outstanding writes, completion record only after every data BRESP, up to 4 records of one
  queue (8 in all) in flight with the CQ tail moved in order after each record's BRESP; a
  failed record write closes the queue's CQ and a queue restart reopens it at CQ_TAIL with that
  entry's phase; up to 4 spill bursts per core in flight, one spill park per core, so a spill
  burst that waits for room holds later AWs only behind its own core's parked burst; AXI port mux with whole-burst W arbitration and one response
  router cell for R and B. A parity retry waits for the first attempt's BRESPs in its cluster
  (the output arbiter's hold), so other jobs' output passes it.
- RAS: one error-log record per event (the RAM field names the RAM or RAM_NONE; a failed record
  write is logged beside the job's own status), correctable and uncorrectable counters per RAM,
  one- or two-bit injection from the CSRs into the read reorder buffer, the descriptor buffer,
  the context store, the key store, the node stack of any core, the state-bank parity and the
  midstate-store parity of any core (across the CSR crossing; one injection and scrub register
  block, hce_inj_regs, in each domain), background scrubbing of those five SECDED RAMs in free
  port cycles with a programmable interval (off by default; one live-content input of the
  scrub controller, carried with the read; the node-stack scrubber skips free entries), error
  causes with enables for the error interrupt, log overflow.
- Security locks (FEAT_LOCKS, REG_LOCK, REG_LOCK_CNT): the life-cycle input `inj_en_i`
  (synchronized into both domains, locked after reset until it reads 1) and the sticky INJ_LOCK
  make the injection registers read zero, refuse writes and drop an armed injection; a key slot
  loaded with SIDEBAND_ONLY refuses CSR loads (kept by a zeroize); the sticky KEY_CSR_LOCK
  refuses every CSR key load and zeroize while sideband operations go on; refusals are counted
  and set ERR_CAUSE bits 5 and 6 (`test_locks`).
- Idle clock gating (FEAT_CLK_GATE): each cluster's eclk runs through the technology clock gate
  (the ASAP7 flows use the library's ICG cell) and is gated while the cluster is idle (no job,
  no save or restore, no request or response outstanding, nothing in the output path, node
  stack swept; node-stack scrubbing or an armed injection keep it on); the dispatcher's offer
  wakes it with no lost cycle; `CG_CTRL` (engine offset 0x80) disables it, `CG_GATED` + 4c
  counts core c's gated cycles.
- CSR block (AXI4-Lite, back-to-back accesses; at an engine-only reset the cut window opens at
  the AXI4 port guard's acknowledge and sees the internal reset only through a synchronizer,
  and every access taken before the window closes answers SLVERR, also one held behind a busy B
  or R register), interrupt raw/status/mask per CQ with coalescing (count threshold
  and timer), per-queue completed-job and error counters, ID, version, configuration and
  feature registers.
- aclk/eclk crossings through Gray-pointer asynchronous FIFOs and request/acknowledge
  handshakes; reset of either domain holds both sides of every crossing in reset; an
  engine-only reset is a request that the AXI4 port guard acknowledges once it has stopped
  granting and owes no W beat.
- CHAIN jobs: up to 255 steps of one hash (every algorithm but cSHAKE) over a one-block
  template read once per job, with the step counter written big-endian at up to two offsets and
  the previous step's truncated output fed back at its offset inside the cluster (no memory
  round trip); every step starts from a cached prefix midstate (a context slot, restored once
  per job, then held in the core's midstate store for SHA-2 and Keccak alike); every CHAIN
  algorithm uses the direct feedback path: each step after the first is one CORE_INIT that
  patches the block-buffer image from the previous step's output (H for SHA-2, state lanes
  0..7 for Keccak) and the counter, then one CORE_BLOCK (71 eclk per paired SHA-256 step, 87 per
  SHA-384/512 step, 25 per Keccak step); the chain sequencers buffer only the HMAC digest (8 and
  4 words); two SHA-256 chains pair on one core in lockstep, a
  CHAIN lane waits for its partner only while that partner runs a CHAIN/TREE pass (no
  time-out); many chains on one midstate run at once (the dispatcher lets jobs that only read a
  context share it).
- TREE jobs: up to 4,096 leaves reduced pairwise to a root with a template of up to two blocks,
  the children, height and index patched in, the left-balanced shape of RFC 6962 section 2.1;
  live nodes in a 64-entry SECDED node stack per core (injection, correctable events, scrub,
  STACK_ECC); past the descriptor's or the per-core CSR limit the oldest entries spill to the
  scratch buffer through the write DMA and return through the read DMA, the read held until the
  write's BRESP (WRITE_BUS / DATA_BUS on an AXI error). A SHA-224/256 tree of 8 leaves or more
  runs on both lanes of its core, two independent nodes in flight (in-flight pairing); a smaller
  one runs on lane 0 beside a SHA-224/256 job. The node template sits in a RAM behind the RAM
  wrapper.
- HMAC for the six SHA-2 digests (ipad and opad blocks framed from the key store, the outer pass
  chained inside the cluster on the inner digest) and KMAC128/256 and KMACXOF128/256 with a
  customization string and any output length; both also as multi-part sessions (the context
  records the key slot and generation); HMAC-SHA-224/256 jobs pair like other SHA-256 jobs.
- Key store: NUM_KEYS write-only slots of up to 64 bytes in SECDED RAM (injection, correctable
  events, scrub), with length, policy (HMAC-SHA-256, HMAC-SHA-512, KMAC128, KMAC256) and a
  generation; loads and zeroizes over the CSRs and the sideband port, taken round-robin into the
  key-load FIFO; a zeroize (or a load) of a slot in use refuses new users, ends its holders'
  jobs KEY_ZEROIZED with no output, waits for them and bumps the generation, so a session
  context made with the old key fails its restore; KEY_EMPTY, KEY_POLICY, KEY_ECC (detail 0);
  key registers read zero. A load or zeroize that waits for its slot's holders is set aside, so
  operations on other slots go on, each slot in order; the sideband port's key_ready_o is a
  flop; no key byte stays in the staging register, sideband register, key-load FIFO, parked
  load, beat FIFOs or the cluster's beat buffer after use; a KMAC job fetches its key only when
  the padding unit is due to take it.
- Midstate store per core (25 x 64 bits, a parity bit per 32-bit half): the SHA-2 and Keccak
  midstates of CHAIN and TREE jobs; one bad group reloads it from the context store and the
  step runs (counted as corrected), direct-feedback chain steps included, two groups or a repeat end the job STATE_PARITY (log RAM
  RAM_MIDSTATE); injection through the INJECT registers.
- SAMPLE jobs (rejection sampling, next-release feature, FEAT_SAMPLE): SHAKE128/256 of a seed
  cut into g-bit candidates (g = 4, 8, 12, 16, 24, least significant bit first), masked to w
  bits and kept below a programmable q; N = 1..1,024 little-endian coefficients of 2 or 4
  bytes; optional FIPS 204 eta maps; ML-KEM SampleNTT, ML-DSA RejNTTPoly and RejBoundedPoly.
  One sampler per cluster between squeeze and output takes one squeeze word per eclk, and the
  XOF stops once N are kept.
- Option (next release): two SHA-2 rounds per cycle, `SHA2_ROUNDS_PER_CYCLE = 2` (configuration
  `rtl/cfg/datacenter_rot_2r.f`, Datacenter-RoT with the option; REG_FEATURE bit 17), for every
  SHA-2 mode, dual-lane SHA-256 with the carry split at bit 32 in both rounds, two W words and
  two K constants per cycle, parity regenerated on every lane write; Keccak unchanged. The
  default is one round per cycle, so the two shipped configurations are unchanged. With the
  option, the parity of a state-bank half written by a round is taken one cycle later from the
  stored value (core page, Parity pipeline).
- Next-release options, incomplete and off in both shipped configurations (each page lists what
  is built and what is not):
  - Masked Keccak (`MASKED_KECCAK`, configuration `rtl/cfg/datacenter_rot_masked.f`; core part
    only): a second 25 x 64 share bank and block-buffer share, a two-cycle first-order DOM round
    (theta, rho, pi, iota per share; chi with a register stage and 1,600 fresh bits per round),
    a Trivium-based PRNG per core with reseed after a programmable number of permutations,
    masked jobs waiting for seeds with no unmasked fallback, the squeeze unit joining shares
    only for output bytes. Built and tested at the core bench (`make -C dv/unit/core MASKED=1`,
    `perf-masked`, `leak`, `leak-mutants`) with a SymbiYosys proof of the masked chi row; the
    cluster ties the masked ports off, so no job can be masked yet (the descriptor flag gives
    DESC_INVALID, FEAT_MASKED is clear). The entropy port, key shares, masked sessions,
    registers and time-out are specified in `doc/units/masking.rst` and not built.
  - AXI4-Stream inline path (`INLINE_EN`; `hce_top` has no stream ports yet): the inline unit
    `rtl/inline/` is built and unit-tested (`make -C dv/unit/inline`, configurations dc, small,
    w64): a SECDED packet buffer with injection and scrubbing, a packet table in arrival order
    with free-space accounting, job offers before TLAST, TKEEP null bytes dropped by the hash
    reader, APPEND digest beats flagged in TUSER, RECORD cut-through, the too-long rule, the
    STREAM_TID, PACKET_TOO_LONG, DATA_ECC and ABORTED statuses in TUSER, flush and engine-reset
    handling, an AXI4-Stream protocol checker on both ports. The job, read, digest and RECORD
    paths into the engine, the profile CSRs and the padding unit's open-length rule are
    specified in `doc/units/inline.rst` and not built.
  - Fault detection by recomputation (`VERIFY`, configuration `rtl/cfg/datacenter_rot_verify.f`):
    the output arbiter's compare channels (`hce_vfy_cmp`, `hce_vfy_route`, unit bench
    `dv/unit/vfy_cmp`) and a silent state-bank fault injection in the core (`SILENT_INJ`,
    `make -C dv/unit/core SINJ=1`); no verified job can be placed yet (queue manager,
    dispatcher, cluster and read-DMA parts, CSRs, sessions, TREE: `doc/units/verify.rst`,
    Implementation status); FEAT_VERIFY reads 0 and the descriptor's verify flag gives
    DESC_INVALID.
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
| contexts | 64 | 4 |
| key slots | 16 | 2 |

`rtl/cfg/datacenter_rot_2r.f`, `datacenter_rot_masked.f` and `datacenter_rot_verify.f` are
Datacenter-RoT with the two-rounds-per-cycle, masked Keccak and recompute options; each is
linted, elaborated and tested in CI (a subset of the top-level tests, `make
test-top-datacenter_rot_2r` and the like) but none is a shipped configuration.

## Build and test

The test command is `make ci`: lint, test, elab, coverage, formal and mutants in one parallel
make run (`JOBS`, default nproc), then each target's verdict and wall-clock time; it fails when
any of them fails. Every test suite runs once, in the coverage build: CI's test verdict comes
from the instrumented build (the same tests, seeds and random initial state as `make test`,
assertions on, plus Verilator `--coverage-line --coverage-user`), and the same run gives the
coverage figure; `make test` (plain build) is unchanged and not run in CI. `bash
.ci/run` checks the EDA tools of the machine (Verilator 5 with verilator_coverage, slang, Yosys
with read_slang, SymbiYosys with yices, eqy, Verible), installs missing distribution packages
(make, gcc, perl, openssl, python3-venv) with apt-get and `dv/requirements.txt` into `.venv`,
and runs `make ci`; a missing tool fails it.

- `make lint`: Verilator -Wall and slang on both configurations and every module alone,
  Verible's format and line-length check, gcc on `sw/`.
- `make test`: every unit bench and the top-level pyuvm suites on both configurations (and the
  listed subsets of the option configurations `datacenter_rot_2r`, `datacenter_rot_verify`,
  `datacenter_rot_masked`), fixed seeds, assertions on; `dv/known_failures.txt` lists the tests that may fail (none today).
- `make elab`: Yosys reads the whole design per configuration (no latch, loop, undriven or
  multiply driven net).
- `make formal`: the SymbiYosys proofs of `dv/formal`, by k-induction (arbiters, key-load
  arbiter, synchronous and asynchronous FIFO, credit counter, scrub controller, the
  dispatcher's ordering matrices, the completion writer's in-order CQ tail; abc pdr for the
  two-round SHA-2 round control); each property is also a bound SVA checker in the unit or
  top-level benches.
- `make mutants`: the 30 deliberate one-line faults of `dv/mutants/mutants.tsv`, each applied to
  a copy of the tree and run against its test (a build error or time-out is not a kill).
- `make coverage`: every unit and top-level suite in the coverage build, merged with
  verilator_coverage; `build/cov/report.txt` has the per-folder table of `rtl/`, the
  exclusions, the files without coverage points, the not-measured return arms and the test
  plan's cover points with hit counts; `build/cov/missed.txt` has the missed lines per file. It
  fails below 90 % of lines or branches, on a point without a hit, on a file of `rtl/` with code
  but no coverage point, on a suite or test without data, and on an excluded line that ran,
  unless `dv/known_coverage_gaps.txt` or `dv/tools/cov_exclude.txt` names it with a reason.
- `make -C dv/unit/<unit>` for one unit bench; `make -C dv/top` for the top-level tests
  (`CFG=secure_boot`, `CFG=datacenter_rot_2r` for the two-round option, `make -C dv/top perf`
  for the measurements).
- Synthesis (Yosys for ASAP7 and OpenSTA, `FLOW_HOME` with the ASAP7 platform): `make synth`
  (the whole Datacenter-RoT top level, RAM wrappers as black boxes, both clocks, about 45
  minutes), `make synth-core`, `make synth-qm`, `make synth-disp`, `make synth-key`, `make
  synth-pad` (one unit), `make cluster-area` (cells and flops of every submodule of a cluster).
- Outside CI, for the release: `make pnr` (Secure-boot, unit by unit through the OpenROAD flow
  for ASAP7, hours; `make pnr-report` reads the reports), `make gl-smoke` and `make gl-xcheck`
  (the Secure-boot netlist: test_smoke in Verilator, reset from X in Icarus; about an hour of
  synthesis and a 40-minute, 7 GB Verilator build), `make test-ram` (the RAM users' unit tests on
  the ASAP7 macro models), `make lint-asap7`, and `make -C dv/unit/cluster sweep` (every length
  within 9 bytes of every block or rate boundary up to 8 KiB in every mode, about three hours).

Wall-clock times of the last `bash .ci/run` on this machine's 8 cores, while a synthesis run
(two ABC processes) and, for its first 40 minutes, three layout jobs shared the machine (upper
bounds; `make ci` prints them at its end): `make ci` 87 min 13 s; inside it, every test suite
in the coverage build 86 min 57 s (the longest: top-level Datacenter-RoT 76 min, Secure-boot 58
min, the two-round subset 43 min, the cluster benches 32 and 32 min, the masked subset 23 min,
the recompute subset 16 min), `make mutants` 68 min 35 s, `make lint` 11 min 50 s, `make
formal` 2 min 39 s, `make elab` 1 min 18 s, the coverage report 16 s. That is above the half
hour that `make ci` aims at on this machine (Known issues).

## Measured results

Measured in simulation (Verilator) or by synthesis before placement; each figure names the
make target that measured it. Targets are the requirements' figures at Datacenter-RoT; a
figure without a requirement is printed by its test as INFO.

| figure | target | measured | make target |
|---|---|---|---|
| SHA-512, eclk per 1024-bit block, 4 KiB messages, one cluster | <= 88 | 84.0 | `make -C dv/unit/cluster perf` |
| dual-lane SHA-256, eclk per two 512-bit blocks, 4 KiB messages, one cluster | <= 72 | 68.06 | `make -C dv/unit/cluster perf` |
| SHAKE256, eclk per 1088-bit block, 4 KiB messages, one cluster | <= 28 | 24.0 | `make -C dv/unit/cluster perf` |
| dual-lane SHA-256 at the top level, eclk per two 512-bit blocks per core, 40 queued 4 KiB SHA-256 jobs (eight or more eligible) | <= 72 | 69.79 (worst core 70.24) | `make -C dv/top perf` (`test_pair_perf`) |
| pairing rate: share of SHA-224/256 blocks run with both lanes busy | INFO | 96.7 % (40 SHA-256 jobs), 81.0 % (random mix with every algorithm), 80.4 % (HMAC jobs) | `make -C dv/top perf` (`test_pair_perf`, `test_pair_mix`); `make -C dv/top TESTCASE=test_hmac` |
| 64-byte SHA-256 on an idle engine, 20-cycle memory, aclk from doorbell to the completion record's BRESP | <= 320 | 309 (Secure-boot: 316) | `make -C dv/top perf` (`test_latency`) |
| aclk cycles with valid read data, four SHAKE256 4 KiB jobs, 100-cycle memory | >= 75 % | 100 % over the data phase (91.1 % from the first AR) | `make -C dv/top perf` (`test_read_util`) |
| completions per 1,000 aclk on one queue, 100-cycle memory | INFO | 22.5 (64-byte SHA-256), 40.0 (DESC_INVALID); 4 records in flight | `make -C dv/top perf` (`test_cq_rate`) |
| resident-context hits and aclk saved per session part | INFO | back to back 13 of 13 hits, interleaved 0 of 27; SHA3-512 77-byte parts 166.7 vs 182.6 aclk (15.9 saved), SHA-512 128-byte parts 0.1 saved (the restore hides behind the source read) | `make -C dv/top perf` (`test_ctx_residency`) |
| one core cluster, ASAP7 slow corner, eclk 400 MHz: worst setup slack / cells | >= 0 ps | +528.7 ps / 88,335 cells, measured before the chain and tree sequencers and the MAC passes were added (not re-run on this RTL) | `make synth-core` |
| one core cluster, cells and flops by submodule (every module kept, RAM wrappers as macros), on the RTL before this landing's squeeze, chain and clock-gating changes | INFO | 204,440 cells, 18,225 flops, 2 RAM macros (core 97,969 with the state bank 27,138, block buffer and patch 19,557, midstate store 11,545; chain and tree sequencers 46,246; squeeze path 32,177 with the sampler 20,829; padding 11,227); table in the cluster page; not re-run after the changes below | `make cluster-area` |
| squeeze unit alone, cells / area (one 21-to-1 word select instead of two) | INFO | 9,237 / 1,288 um2 (before: 10,981 / 1,457) | `syn/synth_unit.sh hce_squeeze rtl/core/core.f` |
| chain sequencer alone, lane 0 / lane 1, cells (template buffers now hold only the HMAC digest, 8 and 4 words) | INFO | 6,244 / 4,688 (before: 15,801 / 5,625); the block buffer with the patch for every CHAIN algorithm 37,488 cells (21,401 with the SHA-256-only patch, 5,145 without a patch) | `syn/synth_unit.sh hce_cts_chain`, `syn/synth_unit.sh hce_core_bbuf` |
| idle clock gating: wake-up of a gated cluster, offer to accept / share of gated cycles, one 200-byte job every 2,000 eclk | INFO | 0 eclk / 91.5 % | `make -C dv/unit/cluster` (`test_cluster_clkgate`) |
| idle clock gating at the top level: share of gated eclk of all cores, 12 short jobs one at a time | INFO | 93.0 % (4 cores) | `make -C dv/top TESTCASE=test_clk_gate` |
| two SHA-2 rounds per cycle (`datacenter_rot_2r`): SHA-512 eclk per 1024-bit block / dual-lane SHA-256 eclk per two blocks / single-lane SHA-256 eclk per block, one cluster | <= 48 / <= 40 / <= 40 | 44.00 / 36.06 / 36.00 | `make -C dv/unit/cluster perf SHA2_RPC=2` |
| two SHA-2 rounds per cycle: dual-lane SHA-256 at the top level, 40 queued 4 KiB jobs, eclk per two blocks per core; 16 SHA-256 chains of 15 steps | <= 40; INFO | 37.30 (worst core 37.53); 2,077 eclk (measured before the direct chain feedback landed) | `make -C dv/top perf CFG=datacenter_rot_2r` (`test_pair_perf`, `test_chain_perf`) |
| two SHA-2 rounds per cycle: one cluster at eclk 400 MHz, ASAP7 slow corner, worst setup slack | >= 0 ps | -457 ps after two attempts (best period 2.96 ns, 338 MHz: 7.9 bits/ns SHA-512 and 9.6 bits/ns dual-lane SHA-256 per core); MISS. Third attempt (parity pipeline) not measured: the run was stopped after 67 minutes in ABC | `make synth-core SHA2_RPC=2` |
| Secure-boot layout units, ASAP7, WC and BC: routed with no unrouted net, no DRC, no negative slack | all 54 units | 33 of 54 routed clean on the release RTL (smallest margins: setup +121.1 ps core_sha2_round WC, hold +18.3 ps core_ctrl BC); none failed a check; 21 not laid out (time); MISS after three runs (8, 17, 33 units) | `make pnr` (`make pnr-report`) |
| Secure-boot gate-level netlist on the release RTL (377,442 cells, 16 RAM macros): test_smoke; reset from X | pass | not finished: the Verilator build of the netlist (with the clock gate's latch model) was still compiling when this landing was made, so test_smoke did not run on the release RTL (it passed on commit 92f009f, before the clock gate); PASS (14 control outputs known 32 to 96 aclk after both resets release) | `make gl-smoke`; `make gl-xcheck` |
| RAM users' unit tests on the ASAP7 macro models (secded 2p and 1p, ctx, key), release RTL | pass | PASS, 4 of 4 | `make test-ram` |
| line / branch coverage of all of `rtl/`, every unit and top-level suite, both shipped configurations and the option subsets | >= 90 % / >= 90 % | 99.3 % (7,776 of 7,832) / 99.0 % (3,784 of 3,824); 121 of 155 files with coverage points (the rest declarations, structure or excluded with a reason); the test plan's cover points hit but for the six listed in `dv/known_coverage_gaps.txt` | `make coverage` (in `make ci`) |
| mutants: 30 one-line faults (`dv/mutants/mutants.tsv`) | none survives unexplained | 28 killed, 1 proved equivalent (eqy), 1 waived | `make mutants` (in `make ci`) |
| formal proofs | all pass | 13 of 13 proofs and one cover run pass (k-induction; abc pdr for the two-round SHA-2 control; the masked chi row at depth 3) | `make formal` |
| queue manager (8 queues), ASAP7 slow corner, aclk 500 MHz: worst setup slack / cells | >= 0 ps | +95.5 ps / 135,276 cells | `make synth-qm` |
| dispatcher (4 cores, window 16), ASAP7 slow corner, eclk 400 MHz: worst setup slack / cells | >= 0 ps | +889 ps / 39,602 cells | `make synth-disp` |
| key store (16 keys, 4 cores; RAM model as flops), ASAP7 slow corner, eclk 400 MHz: worst setup slack / cells | >= 0 ps | +1,085 ps / 58,052 cells (11,887 flops), after the key beat path was registered | `make synth-key` |
| padding unit with its key port, ASAP7 slow corner, eclk 400 MHz: worst setup slack / cells | >= 0 ps | +902.4 ps / 10,470 cells | `make synth-pad` |
| key beats of FETCH streams, 64-byte keys, every cluster at once | INFO | 32 beats in 36 eclk (4 clusters), first beat 4 eclk after the FETCH, then one per eclk | `make -C dv/unit/key` (`test_key_perf`) |
| 16 SHA-256 chains of 15 steps, one cached midstate, eclk from the first CHAIN dispatch to the last STATUS word | <= 2,500 | 2,373 (71 eclk per paired step, block to block; before the direct feedback path 3,037) | `make -C dv/top perf` (`test_chain_perf`) |
| the same 16 chains with the feedback at byte 0 / at the end of the template; 16 SHA-512 chains (86-byte template, 64 feedback bytes), eclk per step per lane; 16 SHAKE256 chains | INFO; SHA-512 <= 92 (specification target); INFO | 2,372 / 2,372; 5,658 (94.3 per step: MISS; step loop 87, job head 72); 2,209 (36.8); Secure-boot SHA-512 21,914 (91.3), SHAKE256 7,249 (30.2); before the direct paths 7,201 (120.0) and 3,684 (61.4) | `make -C dv/top perf` (`test_chain_perf_var`) |
| 8 SHAKE256 chains of 15 steps, eclk (per step per core) | <= 32 (specification target) | 1,055 (35.2: MISS; step loop 25, job head 132), Secure-boot 2 chains 893 (29.8); before the direct path 1,790 (59.7) | `make -C dv/top perf` (`test_chain_shake_perf`) |
| 4,096-leaf SHA-256 tree (two-block node template), eclk per node; share of blocks run paired | <= 90; >= 90 % (specification targets, tree sequencer page) | 84.7; 99.7 % (before the pairing 160.5; 0 %); Secure-boot 1,024 leaves 85.3; 99.1 % | `make -C dv/top perf` (`test_tree_perf`) |
| 4,096-leaf SHA-256 tree, one-block template after a cached midstate (22 address bytes, two 16-byte children), eclk per node; paired share | INFO | 49.1; 99.7 % (Secure-boot 49.4; 99.1 %) | `make -C dv/top perf` (`test_tree_perf`) |
| interleaved SHA-256 sessions over both lanes of a core, every part restored and saved, eclk per part | INFO | 47.2 Datacenter-RoT (46.5 before the save/restore core hold was narrowed; pairing fell from 31.0 to 20.7 %), 176.0 Secure-boot (178.1 before) | `make -C dv/top perf` (`test_ctx_dual_lane`) |
| first context save after reset, Datacenter-RoT (the store's sweep ends at 4,169 eclk) | INFO | 346 eclk | `make -C dv/top TESTCASE=test_ctx_early` |
| parity retry beside other jobs: first attempt's BRESPs back after ST_RETRY / retry hold / other jobs' words passed meanwhile / their longest wait | INFO | 961 / 962 eclk / 53 / 0 eclk (Secure-boot hold 490 eclk, one core) | `make -C dv/top TESTCASE=test_retry_pass` |
| SAMPLE: eclk per SHAKE128 rate block while sampling, N = 1,024: SampleNTT (2-byte) / RejNTTPoly (4-byte) | <= 28 | 26.00 / 27.47 (Secure-boot INFO: 30.58 / 39.89) | `make -C dv/top perf` (`test_sample_perf`) |
| SAMPLE: ML-KEM-768 matrix A (9 SampleNTT polynomials) / ML-DSA-65 matrix A (30 RejNTTPoly) over the queues, aclk / eclk; eclk per polynomial per core | INFO | 1,168 / 935, 329.1; 5,904 / 4,723, 594.0 (Secure-boot 2,192 / 1,753, 183.8; 10,208 / 8,167, 266.2) | `make -C dv/top perf` (`test_sample_perf`) |
| masked SHAKE256 / KMAC256 (`MASKED_KECCAK`), 4 KiB, eclk per 1088-bit block, one core | <= 80 (specification target) | 50.00 / 50.00 (51.53 with a reseed every 16 permutations); unmasked SHAKE256 in the masked build 24.00; fresh bits: 1,600 per round plus 1,600 per permutation start | `make -C dv/unit/core perf-masked` |
| fixed-versus-random masked KMAC256 at the core bench, 2,000 runs, 28,224 bit tests (both share banks and the key path at the cycles the masking page names); the two deliberate test bugs (key unshared; chi randomness zero), 400 runs each | abs(t) <= 4.5; both fail | max 3.99; 18.06 and 10.95: both caught | `make -C dv/unit/core MASKED=1 leak`; `leak-mutants` |
| recompute compare channel (one), ASAP7 slow corner, eclk 400 MHz: worst setup slack / cells | >= 0 ps | +1,130 ps / 40,597 cells (6,422 flops) | `make synth-vfy` |
| inline unit with an engine stand-in answering at once: 64-byte SHA-256 APPEND packet, TLAST in to last digest beat out; back-to-back 4 KiB APPEND input rate | INFO | 32 aclk (64-bit: 45); 0.743 beats per aclk over 64 KiB (4 KiB buffer 0.534; the shared read port's bound is 0.5 sustained) | `make -C dv/unit/inline CONFIG=dc` (`test_inline_perf`) |
| 64-byte HMAC-SHA-256 on an idle engine, 20-cycle memory, aclk from doorbell to the completion record's BRESP | INFO | 547 (Secure-boot: 554) | `make -C dv/top perf` (`test_hmac_latency`) |
| whole Datacenter-RoT top level, ASAP7 slow corner, aclk 500 MHz / eclk 400 MHz: worst setup slack, cells | >= 0 ps | aclk +343.1 ps, eclk +397.6 ps, hold +47.2 / +45.1 ps; 1,132,655 cells (134,429 flops) and 15 RAM macros, 168,543 um2 with the macros (release RTL) | `make synth` |

The cluster throughput figures are the mean interval between block starts over every block of
a 4 KiB job in the cluster unit testbench (the core unit testbench, `make -C dv/unit/core perf`,
gives the same 84 / 68 / 24). The top-level dual-lane figure counts the CORE_BLOCK handshakes
of each core in eclk while eight or more submitted jobs have not started. Synthesis is Yosys
with the slang frontend and `-noabc` into the ASAP7 cells, timed with OpenSTA before placement
(ideal clocks, no wire load, data pins only); no placement, routing or fast-corner run was
made.

## Release status

Release 1.0 is tagged `v1.0`. Its RTL is that of commit c7a691a, the landing whose `bash
.ci/run` passed; the tagged commit adds this release's documentation, the layout unit of the
cluster's clock gate and the gate-level view's model of the ASAP7 clock-gate cell, and changes
no RTL. The release criteria and how they stand:

- Every feature of the requirements is on main and tested at the top level; the next-release
  options (two SHA-2 rounds per cycle, SAMPLE jobs, masked Keccak, the inline path,
  recomputation) are parameters that are off in both shipped configurations, and those still
  incomplete are listed as such.
- The known-issues list names no data corruption or hang in the shipped configurations (the
  weaknesses listed for the next-release options are in builds with those options only).
- `make ci` passes with coverage, formal and mutants: the CI run of commit c7a691a passed (44
  min); the figures of that run's `bash .ci/run` are below.
- `make pnr` does not pass: 33 of the 54 Secure-boot layout units are routed clean on the
  release RTL and none failed a check; 21 were not laid out (time). This is the third layout
  run (the first routed 8 units, the second 17); the misses are listed in Known issues with
  these figures, as the release criteria allow after two attempts.

Run on the release RTL (commit c7a691a), outside CI:
- `make pnr` (third run, three units at a time): 33 of 54 units routed clean, smallest margins
  setup +121.1 ps (core_sha2_round, WC) and hold +18.3 ps (core_ctrl, BC); 14 of them are the
  layouts of the earlier RTL, whose netlists after the flow's synthesis are identical
  (integration page, Layout units and results).
- `make synth` (Datacenter-RoT): PASS, aclk +343.1 ps, eclk +397.6 ps, hold +47.2 / +45.1 ps;
  1,132,655 cells (134,429 flops), 15 RAM macros, 168,543 um2 with the macros, before placement
  with ideal clocks.
- `make gl-smoke` (the Secure-boot netlist, 377,442 cells, test_smoke in Verilator): not
  finished: the Verilator build of the netlist (with the clock gate's latch model) was still
  compiling when this landing was made, so test_smoke did not run on the release RTL (it passed
  on commit 92f009f, before the clock gate)
- `make gl-xcheck` (the same netlist from X in Icarus): PASS, 14 control outputs known 32 to 96
  aclk after both resets release; the clock gate's cell now has a model for the Verilator view
  (`rtl/tech/asap7/model/ICGx1_ASAP7_75t_R.sv`: the liberty gives it no function).
- `make test-ram`: PASS, 4 of 4 (secded 2p and 1p, ctx, key on the ASAP7 macro models).
- The length sweep (`make -C dv/unit/cluster sweep`, split over four processes by mode): 6 of 14
  modes finished with 0 errors, 10,431 lengths (SHA-384 and SHA-512/224 2,241 each, SHA3-256
  1,150, SHA3-384 1,492, SHA3-512 2,157, cSHAKE256 1,150); SHA-224, SHA-256, SHAKE128, SHA-512,
  cSHAKE128, SHA-512/256, SHA3-224 and SHAKE256 had not finished (their processes were ended
  with the session)

Not run on the release RTL: `make synth-core` (the one-round cluster) and `make cluster-area`
(run after the release on main's RTL), the layouts of the 21 units above, a fast-corner timing
of the whole top level.

Run for the landing whose RTL is the release (commit c7a691a): `bash .ci/run` on a clean clone
with an empty HOME (87 min 13 s on a shared machine; the CI run after the landing passed in 44
min): lint PASS, formal PASS (13 proofs and one cover run), coverage 99.3 % of the lines and
99.0 % of the branches of `rtl/`; five faults that run found were fixed before the landing and
each was checked alone (the landing's CI then passed).

## Known issues

Tests that fail on main are listed in `dv/known_failures.txt`; they stay in the suite and do
not fail `make ci`. Today: none.

Not built yet:
- A second TREE job can not share a core with a first one (one node stack and one tree
  sequencer per core): it waits for a core. A small TREE job shares its core with a
  SHA-224/256 job.
- Next-release features, incomplete (off in both shipped configurations; Features lists what
  is built): masked Keccak has its core part only (`doc/units/masking.rst`, Not built: the
  cluster's share-1 writes and seed distribution, the entropy port and crossing, its registers,
  the time-out and ST_ENTROPY_TIMEOUT, the legal descriptor flag, MASKED_ONLY, key shares,
  masked sessions, shared CHAIN/TREE feedback; the save port reads the joined state, and a
  restore or a CORE_INIT with mid loads share 0 with share 1 zero until the next permutation
  start refreshes the sharing; no entropy time-out, so a masked job without seeds waits for
  ever); the AXI4-Stream inline path has its unit only (`doc/units/inline.rst`: no stream ports
  on `hce_top`, no job, read, digest or RECORD path into the engine, no profile CSRs, no
  open-length rule in the padding unit, so the throughput, mixed-traffic and latency figures
  are not measured); recomputation has its compare channels and the silent-fault injection only
  (`doc/units/verify.rst`: no verified job can be placed; the 330-aclk verified latency and the
  ST_FAULT reliability rows are not measured).
- Masked Keccak: the leakage test is register-level (values and transitions at named cycles) and
  cannot see glitches; a chi without fresh randomness is caught only through the round-23 bank
  transition; with 28k bit tests at +-4.5 a leak-free design fails on about one seed in six (the
  fixed seed passes); the deliberate test bugs ran at 400 runs, not 2,000; the PRNG was not
  checked against Trivium test vectors; cells and 400 MHz timing of the masked core are not
  measured (about 16,000 extra flops per core); `rnd_wait_o` counts only N-cycle waits.
- Recompute option: the compare FIFOs are flops (about 40,600 cells per channel, four channels),
  to move into two-port RAMs; the silent-fault XOR after the round adders is not timed; a
  mismatch that cuts a burst keeps the output arbiter locked on the channel until both runs end;
  the read protocol's no-deadlock argument is reasoning only; a VERIFY build with fewer than four
  cores is not linted.
- Inline unit: not synthesized or timed (the packet table's release calculation and the hash
  reader's merge stage are the likely 500 MHz paths); if its enable drops while a beat is
  offered, the ingress skid buffer's valid falls (the handshake checker would fire; not
  exercised); a flush waits for the STATUS word of every taken job, so it never ends if the
  engine stops without an engine abort; its error-record type is its own, not the RAS record;
  its bench and engine stand-in were written by the unit's designer.

Measured misses and weaknesses:
- Two SHA-2 rounds per cycle (`datacenter_rot_2r`, an option, not a shipped configuration) miss
  eclk 400 MHz after two attempts: `make synth-core SHA2_RPC=2` reaches -457 ps (best period
  2.96 ns, 338 MHz); the core's own worst path is the parity bit of e after two rounds (-270
  ps: two carry-propagate adds in series and the parity tree), the cluster's worst is in the
  padding unit, measured before its key beat path was registered. Not tried: a balanced parity
  tree after the second adder, or parity predicted from the adder carries. A third attempt is
  built (the parity of a state-bank half written by a round is taken one cycle later from the
  stored value, core page, Parity pipeline) but its `make synth-core SHA2_RPC=2` run was stopped
  after 67 minutes in ABC on the shared machine, so its slack is not known. It opens a window:
  a flop upset of a, b, e or f in the cycle after a round writes it goes into the parity and is
  not caught (the next round has already read the flipped value). With the option only
  the listed subset of the top-level tests runs (`make test-top-datacenter_rot_2r`), and
  `test_chain_perf` prints PASS against the 2,500 target there instead of INFO.
- Midstate parity: a second midstate
  error in one job is tested at cluster unit level only (the CSRs can not re-arm the injection
  within one step), and a flip between the cluster's check and the CORE_INIT read is caught by
  the state bank's parity (a job retry), tested at core unit level only.
- SHA-512 and SHAKE256 chains miss their per-step specification targets on Datacenter-RoT
  (94.3 against 92, 35.2 against 32; `make -C dv/top perf`, `test_chain_perf_var`,
  `test_chain_shake_perf`; first attempt) although the step loops are 87 and 25 eclk and
  Secure-boot meets both (91.3, 29.8): the four cores' first-pass midstate restores share the
  one context store, and step 0's padding waits for its lane's restore (job head 72 / 132 eclk
  against 48 / 61; inferred from those figures, not traced). Not built: a slot's midstate kept
  on the core across jobs, or the next job's head overlapped with the previous job's tail. No
  test places the Keccak patch's own parity check deterministically (the SHAKE256 parity case
  picks any of the 25 lanes), and no core-unit test drives the wide patch (covered at the
  sequencer, cluster and top levels). The dispatcher's count of a midstate ST_RETRY
  (`hce_disp_win`, DET_PAR_MID_BIT) can no longer be reached from the cluster.
- Area: the block-buffer patch of the direct chain feedback (every CHAIN algorithm) makes the
  block buffer 37,488 cells against 5,145 without a patch (`syn/synth_unit.sh hce_core_bbuf`),
  more than the chain sequencers saved (10,494 cells); the midstate store is about 11,500 cells
  per core, the sampler about 20,800 per cluster (`make cluster-area`). The tree's node template
  is a RAM; the stack map stays in flops (it compares every adjacent pair in one cycle). Only
  the squeeze unit was cut among the cluster's other blocks (cluster page, area table, with the
  reasons the rest was kept); `make cluster-area` was not re-run after the cut.
- Idle clock gating: a cluster with node-stack scrubbing enabled is never gated (the scrubber's
  timer is not on the free clock); the gate's test enable is tied low; the gate is a layout unit
  of its own (`cl_cg`: the ICG cell and its enable timed), but the gated clock's tree to the
  cluster's flops is in no layout unit, so `make pnr` has not timed the gated clock.
- Spill: a spill burst whose core has 4 bursts in flight and one parked still waits at the
  write DMA's closed-burst head and holds the later AWs until that core's next spill BRESP (seen
  at unit level, main configuration, `test_wdma_spill_two_cores`); removing it needs a per-core
  credit to the output arbiter, not built. A fill may hold one node-stack entry above the
  on-chip limit until its combine. The number of spill bursts of a paired tree is checked by
  accounting (bursts equal reads, at least the depths the limit forces), not against a model of
  the paired schedule, which depends on timing.
- Key store: a second operation on a slot whose operation waits for holders, or a second load
  while the parked-load register is occupied, stays at the key-load FIFO head until the
  holder's kill and release (a few eclk); the key RAM wrapper's decode register keeps the last
  key word read. KMAC key beats of keys longer than two beats wait on the key port up to about
  24 eclk after S for the padding unit's key step (none while S is read: `make -C dv/unit/cluster
  full`, `test_cluster_kmac_key`; not checked at the top level).
- Locks: the engine copy of the injection registers sees a falling `inj_en_i` 2 to 3 eclk after
  the pin, so an injection armed before it can still fire in that window.
- Save/restore: the other lane of a cluster waits only for the save/restore engine's core
  accesses (about 10 to 40 eclk, `make -C dv/unit/cluster_ctx`, `test_sr_hold`); the
  interleaved-session figure did not improve (47.2 against 46.5 eclk per part), because the
  freed core is taken by the other lane's single-lane blocks and fewer blocks run paired.
  After reset, the first write of a context slot not yet swept waits up to (NUM_CORES + 1) x 64
  free write-port cycles (437 eclk measured).
- Engine-only reset (`eresetn`): a request that the AXI4 port guard acknowledges; it needs aclk
  running, the engine domain enters reset after the handshake (up to 24 aclk with the port
  ready), and there is no time-out if the interconnect never takes owed W beats.
- After a failed completion-record write, the completions released while the CQ was closed are
  only in the error log; software rewrites CQ entries CQ_TAIL..CQ_TAIL+3 before the restart
  (programming guide).
- Scrubbing: a double-bit word that a scrubber finds before a job reads it gives two error-log
  records (the scrubber's no-job record and the job's); the top-level scrub rows flip single
  bits only (the one-record rule needs the job's record to name the word address, or scrubbers
  that invalidate the slot or log nothing for transient content; both touch several units, not
  built); a full scrub pass of the Datacenter-RoT context store is long, so its unit test
  covers scrubbing under traffic with a test of its own.
- SAMPLE: at Secure-boot the sampling rate is 30.58 / 39.89 eclk per block (INFO; its 64-bit
  write path with 2 outstanding writes is slower than one core's coefficient output); the
  four-core matrix figures look bound by the shared output path (read from the figures, the
  output path's occupancy was not measured); the cluster unit bench has no SAMPLE test (SAMPLE in the cluster is tested at the top
  level).
- Test gaps: a retried job aborted while the dispatcher holds it waiting for a core is not
  reached at the top level (the retry is placed again within a few eclk, before a CSR abort
  can arrive); the abort during the retry's BRESP hold is tested (`test_retry_pass`) and the
  dispatcher bench covers an abort that arrives while the ST_RETRY word is on its way.
  `hce_axi_rsp_route` has
  no bench of its own (covered through the wdma and rdma benches and the top level). Which
  lane's tree message builder reads a flipped node-stack word is checked at unit level only.

Sign-off and physical design:
- Coverage (`make coverage`, in `make ci`): six test-plan cover points have no hit and are
  listed in `dv/known_coverage_gaps.txt` with their reasons: three look for spill reads under
  the spill ID class, which spill reads (through the read DMA) do not carry, two sample a
  traffic term that the bus reset clears before the edge is seen, and SAMPLE_ERRORS lacks a
  SAMPLE job with a bus error on its coefficient write (a missing test). Verilator 5.052 does
  not count an if/else or case arm whose statement is a `return` (61 arms, listed as NOT
  MEASURED in the report); files with only instances and continuous assignments have no
  coverage point (listed as STRUCTURAL); code in a generate branch that no build elaborates is
  not counted. `CTS_CTX_READS` counts CHAIN/TREE jobs that ended OK, not the context-store READ
  requests. The `UC1_BOUNDARY_LENGTHS` bins are merged over both configurations.
- CI time: `make ci` took 87 minutes on the shared machine, against the half hour it aims at
  and within CI's 120-minute limit; the top-level suites in the coverage build are the long
  pole (each test of the Datacenter-RoT suite runs up to 11 minutes there). Not measured on an
  unloaded machine.
- `make pnr` does not pass after three runs: 33 of the 54 Secure-boot layout units are routed
  clean on the release RTL (no unrouted net, no router DRC violation, setup and hold met at WC
  and BC after extraction; smallest margins setup +121.1 ps, core_sha2_round at WC, hold +18.3
  ps, core_ctrl at BC); none failed a check; 21 were not laid out (time): cdc_out_fifo, cl_ctx,
  core_bbuf, cl_pad_lane, cplw, cl_chain1, qm_desc_scrub, dispatcher, core_hreg, cl_squeeze,
  cdc_key_fifo, cdc_cmd_fifo, key_store, core_keccak, cl_chain0, qm_launch, wdma, tree_msg,
  rdma, csr and core_bank (4,425 to 27,955 cells after the flow's synthesis on the earlier RTL;
  detailed routing took 17 to 55 minutes for a unit of 4,000 to 5,000 cells on the shared
  machine). 14 routed units were not laid out again: their netlists after the flow's synthesis
  are identical to those laid out on commit 92f009f. The SDC's hold uncertainty is 20 ps
  (a same-edge hold check sees no period jitter and the skew is in the propagated clocks after
  clock-tree synthesis; setup uncertainty, periods and port delays unchanged; the flow has no
  on-chip-variation derate, so these 20 ps are the only hold margin for extraction and
  variation). report.py reads max slew and max capacitance counts but does not fail on them,
  and its DRC figure is the router log's last violation count. `make pnr PNR_JOBS=N` runs units
  in parallel and goes on past a failing unit; report.py decides. The flow lets `hce_core_rom`
  (inferred as a 16,384-bit ROM) past its memory limit for that one unit.
- The full cluster sweep (`make -C dv/unit/cluster sweep`, every length within 9 bytes of every
  block or rate boundary up to 8 KiB, every mode, 128-bit data) ran in full once, on commit
  92f009f (14 of 14 modes, 25,895 lengths, 0 errors). On the release RTL it was started over
  four processes by mode on the shared machine and ended when this landing was made: 6 of 14 modes finished with 0 errors, 10,431 lengths (SHA-384 and SHA-512/224 2,241 each, SHA3-256 1,150, SHA3-384 1,492, SHA3-512 2,157, cSHAKE256 1,150);
  SHA-224, SHA-256, SHAKE128, SHA-512, cSHAKE128, SHA-512/256, SHA3-224 and SHAKE256 had not finished (their processes were ended when this landing was made). It stays outside CI because of its run time; CI runs a deterministic sample of it.
- `make synth` (Datacenter-RoT) on the release RTL: 1,132,655 cells (134,429 flops), 15 RAM
  macros, setup met at both clocks (aclk +343.1 ps from the completion writer's hold register
  into the read data skid register, eclk +397.6 ps in the padding lane), before placement with
  ideal clocks (syn/sta.tcl: a propagated clock through each cluster's clock gate drives every
  flop of its cluster through one unbuffered net before placement); the gated clock's tree and
  the gate's enable after placement are timed by no run of the whole top. No fast-corner figure
  for the whole top.
- Mutants: one of the two waivers the sign-off allows is used: row 11 (the stale flags' reset
  value is never observed, but its eqy proof, which closed on an earlier revision, no longer
  closes after the scrub controller's live-content input); row 23 is proved equivalent by eqy.
  Row 34 is killed by `test_wdma_spill`: its park phase checks that a data AW passes a parked
  spill burst, and the fault's extra flush cycle at a beat boundary leaves none on the test's
  fixed seed (a timing check of the park, not of data). Rows 14, 15, 17, 22, 23, 30 and 42 were
  drawn on lines that later changes moved or rewrote; the table follows the same statement to
  its new text (row 42: the feedback offset, now carried into the chain patch register). The
  runner fails a row whose result differs from its expected column in either direction. The
  mutant runner builds without C++ optimization.
- Verilator resolves `$past` of a generate-local signal to the first instance: a checker must
  not use it that way (the completion-writer checker keeps a registered copy instead).
- Documentation is reStructuredText; docutils 0.19 parsed every page without an error or a
  warning apart from Sphinx's `toctree` directive and `doc` role in an earlier revision; no
  Sphinx build was run, and no make target runs the docutils check.
