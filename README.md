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
  halt-or-continue policy, restart and abort. A disable's ring reset waits for the queue's
  descriptor reads and launch-stage entries and holds its fetch and grant until done, also
  when the queue is enabled again before (`test_qm_reenable`, `test_qm_reenable_abort`,
  `test_qm_reenable_halt`).
- Read DMA: up to 16 outstanding 16-beat INCR bursts against free reorder-buffer slots (SECDED
  RAM, slot index in ARID), out-of-order data, in-order release per stream, realignment,
  per-stream credits, poison on SLVERR, DECERR or a double-bit buffer error.
- Write DMA and completion writer: byte strobes for unaligned destinations, 4 KiB splits, up to
  8 outstanding writes, completion record only after every data BRESP, up to 4 records of one
  queue (8 in all) in flight with the CQ tail moved in order after each record's BRESP; a
  failed record write closes the queue's CQ and a queue restart reopens it at CQ_TAIL with that
  entry's phase; up to 4 spill bursts per core in flight, one spill park per core, and a spill
  credit of 5 per core at the output arbiter (a Gray count of spill BRESPs returned through the
  crossing), so no waiting spill burst holds the write DMA's later AWs; AXI port mux with whole-burst W arbitration and one response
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
  causes with enables for the error interrupt, log overflow. One error-log record per
  uncorrectable RAM word: a scrubber holds its find (one per RAM) while a job may still read the
  word, drops it when a job reads the word (the job's completion record is the one record), and
  writes the no-job record only when the word is rewritten or found no longer live; the last
  word a job read as uncorrectable is not reported again (`test_scrub_one_record`).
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
  context share it). A SHA-384/512 or Keccak CHAIN job that ends normally leaves its midstate
  in the core's store, and the next CHAIN job of that slot and algorithm, placed on that core by
  a dispatcher residency record and checked against the cluster's midstate tag, starts without
  a context-store read.
- TREE jobs: up to 4,096 leaves reduced pairwise to a root with a template of up to two blocks,
  the children, height and index patched in, the left-balanced shape of RFC 6962 section 2.1;
  live nodes in a 64-entry SECDED node stack per core (injection, correctable events, scrub,
  STACK_ECC); past the descriptor's or the per-core CSR limit the oldest entries spill to the
  scratch buffer through the write DMA and return through the read DMA, the read held until the
  write's BRESP (WRITE_BUS / DATA_BUS on an AXI error). A SHA-224/256 tree of 8 leaves or more
  runs on both lanes of its core, two independent nodes in flight (in-flight pairing); a smaller
  one runs on lane 0 beside a SHA-224/256 job. The node template sits in a RAM behind the RAM
  wrapper. Option TREE_JOBS = 2 (off in both shipped configurations): two tree contexts per
  core, the node stack in two banks of 32 entries, one per context; a SHA-224/256 tree of fewer
  than 8 leaves runs on either lane, beside another small tree or a SHA-224/256 job.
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
  - Masked Keccak (`MASKED_KECCAK`, configuration `rtl/cfg/datacenter_rot_masked.f`): a second
    25 x 64 share bank and block-buffer share, a two-cycle first-order DOM round (theta, rho,
    pi, iota per share; chi with a register stage and 1,600 fresh bits per round), a
    Trivium-based PRNG per core with reseed after a programmable number of permutations, the
    squeeze unit joining shares only for output bytes (core bench: `make -C dv/unit/core
    MASKED=1`, `perf-masked`, `leak`, `leak-mutants`; masked chi row proved in `make formal`).
    Through the top level: the entropy port `ent_valid_i` / `ent_ready_o` / `ent_data_i` (ENT_W
    32 or 64) through the crossing with round-robin seed delivery to the cores, ENT_STATUS,
    ENT_WAITS, ENT_TIMEOUT, RESEED_PERMS, ENT_REPEAT (engine 0x40..0x50), ST_ENTROPY_TIMEOUT,
    ERR_CAUSE_ENTROPY, FEAT_MASKED, the MASKED_ONLY key policy and the descriptor's masked flag
    on one-shot SHA-3, SHAKE, cSHAKE, KMAC and KMACXOF jobs (`make -C dv/unit/cluster MASKED=1`,
    `make -C dv/top CFG=datacenter_rot_masked TESTCASE=test_masked`). Key shares: each key slot
    holds two SECDED shares (a second key RAM with its own scrubber); the sideband port's second
    share `key_data1_i` (the key is `key_data_i ^ key_data1_i`); every load split (CSR) or
    refreshed (sideband) with 512 bits of the key store's own Trivium PRNG, seeded from the
    entropy distribution; zeroize of both shares; REG_INJECT bit 7 SHARE1; share-1 ECC events
    and scrub reports; a masked KMAC job's key shares go through the cluster and the padding
    unit's second packer into block-buffer share 1, and no unit joins them; the MASKED_ONLY
    policy refuses unmasked jobs (`make test-key.masked`, `make -C dv/unit/cluster MASKED=1`).
    Masked sessions, masked CHAIN/TREE, RAM_SHARE_BANK and the share-bank injection are
    specified in `doc/units/masking.rst` and not built.
  - AXI4-Stream inline path (`INLINE_EN`, configuration `rtl/cfg/datacenter_rot_inline.f`): the
    inline unit `rtl/inline/` (unit-tested, `make -C dv/unit/inline`) in the bus domain on the
    `s_axis_*` / `m_axis_*` port group of `hce_top` (tied off with INLINE_EN = 0), the 16 stream
    profiles and global registers (0x600..0x7FC, 0x4C0..0x4DC, `hce_csr_inl`), FEAT_INLINE, the
    packet buffer's RAS paths (RAM id 7: injection, CORR_CNT[7], scrub reports; packet records
    in the error log, ERR_CAUSE bit 7). The job path for closed-length APPEND packets
    (`hce_inline_route`, the queue manager's inline WRR requester, the read-command routing and
    the read-data mux in front of the crossings, the digest routing to the unit's digest
    writer): a packet is hashed once its TLAST is in and leaves with its digest beats
    (`test_inline_append`, `test_inline_latency`, `test_inline_mixed`). RECORD output, CQ
    records, the string cache, open-length jobs and the HALT policy are specified in
    `doc/units/inline.rst` and not built; RECORD packets pass unhashed with ST_ABORTED.
  - Fault detection by recomputation (`VERIFY`, configuration `rtl/cfg/datacenter_rot_verify.f`):
    the queue policy QREG_CTRL[2], the descriptor's verify flag, VERIFY_CTRL and
    VERIFY_TIMEOUT; the dispatcher places a primary and a copy on two cores (DYNAMIC and
    RESERVED, VFY_LAG 2, a verified job waiting for two targets holds younger jobs off idle
    cores); the output arbiter's compare channels (`hce_vfy_cmp`, `hce_vfy_route`); the silent
    state-bank fault through INJECT[6]; VFY_FAULT_CNT, VFY_FAULT_LAST and ERR_CAUSE_FAULT
    (`make -C dv/top CFG=datacenter_rot_verify`, `test_vfy_traffic`, `test_vfy_silent`,
    `test_vfy_random`, `test_vfy_abort`, `test_vfy_pairing`, `test_vfy_cover`, `test_vfy_perf`);
    one read stream (`hce_vfy_fork` in the engine domain: the copy's read commands are dropped
    and each of the primary's beats goes to both runs, released once both have taken it; poison
    and bus errors reach both; `test_vfy_mem_change`, `test_vfy_poison`). Not built: session
    staging, TREE spill compare, compare FIFOs in RAM, a fault status for diverging read
    commands (`doc/units/verify.rst`, Implementation status); FEAT_VERIFY reads 0.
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
  `datacenter_rot_masked`), fixed seeds, assertions on; `dv/known_failures.txt` lists the
  tests that may fail, each with the pattern of the failure it excuses (Known issues names
  them).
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
- Outside CI, for the release: `make pnr` (Secure-boot: the unit-list check, every unit through
  the OpenROAD flow for ASAP7, then the assembled timing of the top level, `make pnr-sta`; hours;
  `make pnr-report` reads the reports), `make gl-smoke` and `make gl-xcheck`
  (the Secure-boot netlist: test_smoke in Verilator, reset from X in Icarus; about an hour of
  synthesis and a 40-minute, 7 GB Verilator build), `make test-ram` (the RAM users' unit tests on
  the ASAP7 macro models), `make lint-asap7`, and `make -C dv/unit/cluster sweep` (every length
  within 9 bytes of every block or rate boundary up to 8 KiB in every mode, about three hours).

Wall-clock times of the last `bash .ci/run` on this machine's 8 cores, with no other build
beside it but a `make lint` in its first five minutes (`make ci` prints them at its end):
`make ci` 34 min 42 s; inside it, every test suite in the coverage build 34 min 27 s (the longest:
top-level Datacenter-RoT 23 min 29 s, Secure-boot 15 min 25 s, the masked subset 14 min, the
masked cluster bench 10 min 40 s, the recompute subset 10 min 27 s, the two-round subset 10 min
3 s, the inline subset 9 min 3 s, the cluster benches 8 min 3 s and 7 min 55 s), `make mutants`
19 min 16 s, `make lint` 8 min 32 s, `make elab` 4 min 49 s, `make formal` 48 s, the coverage
report 15 s. That is above the half hour that `make ci` aims at (Known issues).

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
| one core cluster, cells and flops by submodule (every module kept, RAM wrappers as macros), on main before the block-buffer cut | INFO | 210,856 cells, 17,558 flops, 2 RAM macros (core 116,995 with the block buffer and patch 36,206, state bank 28,244, midstate store 11,652; chain and tree sequencers 34,970; squeeze path 31,007 with the sampler 21,664; padding 11,108); table in the cluster page; not re-run after the cut | `make cluster-area` |
| squeeze unit alone, cells / area (one 21-to-1 word select instead of two) | INFO | 9,237 / 1,288 um2 (before: 10,981 / 1,457) | `syn/synth_unit.sh hce_squeeze rtl/core/core.f` |
| chain sequencer alone, lane 0 / lane 1, cells (template buffers hold only the HMAC digest, 8 and 4 words) | INFO | 6,244 / 4,688 (before: 15,801 / 5,625) | `syn/synth_unit.sh hce_cts_chain` |
| block buffer with the direct chain feedback patch, cells / area / worst setup slack | INFO | 33,503 / 3,737 um2 / +1,261 ps (before the rotated patch: 37,488 / 4,241 um2 / +1,259 ps; without any patch 5,145) | `syn/synth_unit.sh hce_core_bbuf rtl/core/core.f eclk` |
| idle clock gating: wake-up of a gated cluster, offer to accept / share of gated cycles, one 200-byte job every 2,000 eclk | INFO | 0 eclk / 91.5 % | `make -C dv/unit/cluster` (`test_cluster_clkgate`) |
| idle clock gating at the top level: share of gated eclk of all cores, 12 short jobs one at a time | INFO | 93.0 % (4 cores) | `make -C dv/top TESTCASE=test_clk_gate` |
| two SHA-2 rounds per cycle (`datacenter_rot_2r`): SHA-512 eclk per 1024-bit block / dual-lane SHA-256 eclk per two blocks / single-lane SHA-256 eclk per block, one cluster | <= 48 / <= 40 / <= 40 | 44.00 / 36.06 / 36.00 | `make -C dv/unit/cluster perf SHA2_RPC=2` |
| two SHA-2 rounds per cycle: dual-lane SHA-256 at the top level, 40 queued 4 KiB jobs, eclk per two blocks per core; 16 SHA-256 chains of 15 steps (54-byte template, one-byte counter at 17, 32 feedback bytes at 22, 32 output bytes) | <= 40; INFO | 37.30 (worst core 37.53); 2,077 eclk (measured before the direct chain feedback landed) | `make -C dv/top perf CFG=datacenter_rot_2r` (`test_pair_perf`, `test_chain_perf`) |
| two SHA-2 rounds per cycle: one cluster at eclk 400 MHz, ASAP7 slow corner, worst setup slack | >= 0 ps | -12.1 ps after three attempts (best period 2.512 ns, 398 MHz: 9.3 bits/ns SHA-512 and 11.3 bits/ns dual-lane SHA-256 per core); MISS, in the tree sequencer's leaf address path and two padding-unit bits; the core's worst endpoint +14.9 ps; 197,585 cells; RTL before the block-buffer cut (first two attempts -457 ps) | `make synth-core SHA2_RPC=2` |
| Secure-boot layout units, ASAP7, WC and BC: routed with no unrouted net, no DRC, no negative slack of a unit's own paths; assembled timing of the top level | all 64 units; >= 0 ps | 34 of 64 routed clean on main's RTL over two runs (fifth: 28; sixth, of the 36 others: 6) (smallest margins: setup +37.0 ps core_ctrl WC, hold +17.3 ps core_ctrl BC); `key_load_arb` failed at CTS (sixth run); `core_bbuf` stopped in routing, 28 not laid out (time); assembled timing (fifth run) WC setup -37,786.3 / hold -38,415.3 ps, BC -13,723.1 / -15,325.8 ps (26 units routed when it ran, the clock pins of the cluster units without layout behind no tree); MISS after six runs | `make pnr` (`make pnr-report`, `make pnr-sta`) |
| Secure-boot gate-level netlist on main's RTL (378,028 cells): reset from X; test_smoke | pass | PASS (16 control outputs known 32 to 96 aclk after both resets release); PASS (two jobs, SHA-256 and SHA3-256, digests checked) | `make gl-xcheck`; `make gl-smoke` |
| RAM users' unit tests on the ASAP7 macro models (secded 2p and 1p, ctx, key), release RTL | pass | PASS, 4 of 4 | `make test-ram` |
| line / branch coverage of all of `rtl/`, every unit and top-level suite, both shipped configurations and the option subsets | >= 90 % / >= 90 % | 99.2 % (8,689 of 8,757) / 99.0 % (4,209 of 4,250); 133 of 166 files with coverage points (the rest declarations, structure or excluded with a reason); every test-plan cover point hit (also `DMA_SPILL_READ_ORDER`, the one point `dv/known_coverage_gaps.txt` still lists, 223 hits) | `make coverage` (in `make ci`) |
| mutants: 30 one-line faults (`dv/mutants/mutants.tsv`) | none survives unexplained | 28 killed, 1 proved equivalent (eqy), 1 waived | `make mutants` (in `make ci`) |
| formal proofs | all pass | 13 of 13 proofs and one cover run pass (k-induction; abc pdr for the two-round SHA-2 control; the masked chi row at depth 3) | `make formal` |
| queue manager (8 queues), ASAP7 slow corner, aclk 500 MHz: worst setup slack / cells | >= 0 ps | +95.5 ps / 135,276 cells | `make synth-qm` |
| dispatcher (4 cores, window 16), ASAP7 slow corner, eclk 400 MHz: worst setup slack / cells | >= 0 ps | +889 ps / 39,602 cells | `make synth-disp` |
| key store (16 keys, 4 cores; RAM model as flops), ASAP7 slow corner, eclk 400 MHz: worst setup slack / cells | >= 0 ps | +1,085 ps / 58,052 cells (11,887 flops), after the key beat path was registered | `make synth-key` |
| padding unit with its key port, ASAP7 slow corner, eclk 400 MHz: worst setup slack / cells | >= 0 ps | +902.4 ps / 10,470 cells | `make synth-pad` |
| key beats of FETCH streams, 64-byte keys, every cluster at once | INFO | 32 beats in 36 eclk (4 clusters), first beat 4 eclk after the FETCH, then one per eclk | `make -C dv/unit/key` (`test_key_perf`) |
| 16 SHA-256 chains of 15 steps, one cached midstate (54-byte template, one-byte counter at 17, 32 feedback bytes at 22, 32 output bytes), eclk from the first CHAIN dispatch to the last STATUS word | <= 2,500 | 2,373 (71 eclk per paired step, block to block; before the direct feedback path 3,037) | `make -C dv/top perf` (`test_chain_perf`) |
| the same 16 chains with the feedback at byte 0 / at the end of a 55-byte template (at 23); 16 SHA-512 chains (86-byte template, counter at 17, 64 feedback bytes at 22, 64 output bytes), eclk per step per lane; 16 SHAKE256 chains (54-byte template, counter at 17, 32 feedback bytes at 22, 64 output bytes) | INFO; SHA-512 <= 92 (specification target); INFO | 2,372 / 2,372; 5,586 (93.1 per step: MISS, second attempt; step loop 87, head 57 median, tail 117; first attempt 5,658 / 94.3); 1,933 (32.2); Secure-boot SHA-512 21,914 (91.3), SHAKE256 7,068 (29.4, measured with the withdrawn padding release); before the direct paths 7,201 (120.0) and 3,684 (61.4) | `make -C dv/top perf` (`test_chain_perf_var`) |
| 8 SHAKE256 chains of 15 steps (54-byte template, one-byte counter at 17, 32 feedback bytes at 22, 32 output bytes), eclk (per step per core) | <= 32 (specification target) | 975 (32.5: MISS, second attempt; step loop 25, head 132 median for a first job, a later job from the kept midstate 52; first attempt 1,055 / 35.2; 957 / 31.9 with the padding released during the restore, withdrawn: Known issues), Secure-boot 2 chains 868 (28.9, with that release); before the direct path 1,790 (59.7) | `make -C dv/top perf` (`test_chain_shake_perf`) |
| 4,096-leaf SHA-256 tree (two-block node template), eclk per node; share of blocks run paired | <= 90; >= 90 % (specification targets, tree sequencer page) | 84.7; 99.7 % (before the pairing 160.5; 0 %); Secure-boot 1,024 leaves 85.3; 99.1 % | `make -C dv/top perf` (`test_tree_perf`) |
| 4,096-leaf SHA-256 tree, one-block template after a cached midstate (22 address bytes, two 16-byte children), eclk per node; paired share | INFO | 49.1; 99.7 % (Secure-boot 49.4; 99.1 %) | `make -C dv/top perf` (`test_tree_perf`) |
| two 256-leaf SHA-256 trees (16-byte nodes, one-block template), eclk per node: one after the other on one lane / paired / at once on one core (TREE_JOBS = 2, unit core model) | INFO | 89.6 / 46.4 / 45.1 | `make -C dv/unit/cts_tree TB=dual` (`test_tree_dual_perf`) |
| two small SHA-256 trees at once on one core (TREE_JOBS = 2, Secure-boot): rounds seen both at once; aborts beside a running tree; STACK_ECC in each half | INFO | 8 of 10; 3 of 3; lane 0 word 0x8, lane 1 word 0x100 | `make -C dv/top TREE_JOBS=2 CFG=secure_boot TESTCASE=test_tree_dual` |
| interleaved SHA-256 sessions over both lanes of a core, every part restored and saved, eclk per part | INFO | 47.2 Datacenter-RoT (46.5 before the save/restore core hold was narrowed; pairing fell from 31.0 to 20.7 %), 176.0 Secure-boot (178.1 before) | `make -C dv/top perf` (`test_ctx_dual_lane`) |
| first context save after reset, Datacenter-RoT (the store's sweep ends at 4,169 eclk) | INFO | 346 eclk | `make -C dv/top TESTCASE=test_ctx_early` |
| parity retry beside other jobs: first attempt's BRESPs back after ST_RETRY / retry hold / other jobs' words passed meanwhile / their longest wait | INFO | 961 / 962 eclk / 53 / 0 eclk (Secure-boot hold 490 eclk, one core) | `make -C dv/top TESTCASE=test_retry_pass` |
| scrub-found uncorrectable words, one error-log record each: context store (find, then restore) / context store (find, slot invalidated) / descriptor buffer (find, then launch) | INFO | one record each | `make -C dv/top TESTCASE=test_scrub_one_record` (both configurations) |
| SAMPLE: eclk per SHAKE128 rate block while sampling, N = 1,024: SampleNTT (2-byte) / RejNTTPoly (4-byte) | <= 28 | 26.00 / 27.47 (Secure-boot INFO: 30.58 / 39.89) | `make -C dv/top perf` (`test_sample_perf`) |
| SAMPLE: ML-KEM-768 matrix A (9 SampleNTT polynomials) / ML-DSA-65 matrix A (30 RejNTTPoly) over the queues, aclk / eclk; eclk per polynomial per core | INFO | 1,168 / 935, 329.1; 5,904 / 4,723, 594.0 (Secure-boot 2,192 / 1,753, 183.8; 10,208 / 8,167, 266.2) | `make -C dv/top perf` (`test_sample_perf`) |
| masked SHAKE256 / KMAC256 (`MASKED_KECCAK`), 4 KiB, eclk per 1088-bit block, one core | <= 80 (specification target) | 50.00 / 50.00 (51.53 with a reseed every 16 permutations); unmasked SHAKE256 in the masked build 24.00; fresh bits: 1,600 per round plus 1,600 per permutation start | `make -C dv/unit/core perf-masked` |
| fixed-versus-random masked KMAC256 at the core bench, 2,000 runs, 28,224 bit tests (both share banks and the key path at the cycles the masking page names); the two deliberate test bugs (key unshared; chi randomness zero), 2,000 runs each | abs(t) <= 4.5; both fail | max 3.99; 35.27 (K_bb0) and 20.90 (T_NC23_b1): both caught (at 400 runs 18.06 and 10.95) | `make -C dv/unit/core MASKED=1 leak`; `leak-mutants` |
| masked SHAKE256 / KMAC256 through the cluster (descriptor flag path), 4 KiB, eclk per 1088-bit block | <= 80 (specification target) | 50.00 / 50.00; unmasked SHAKE256 in the masked build 24.00 | `make -C dv/unit/cluster MASKED=1` (`test_cluster_masked_perf`) |
| recompute compare channel (one), ASAP7 slow corner, eclk 400 MHz: worst setup slack / cells | >= 0 ps | +1,130 ps / 40,597 cells (6,422 flops) | `make synth-vfy` |
| verified 64-byte SHA-256 on an idle engine (`datacenter_rot_verify`, every job of queue 0 verified), 20-cycle memory, aclk from doorbell to the completion record's BRESP | <= 330 | 317 with the one read stream (319 before it, with the copy's own second read) | `make -C dv/top CFG=datacenter_rot_verify perf` (`test_vfy_latency`) |
| dual-lane SHA-256 with every queue VERIFY (40 queued 4 KiB jobs, 20-cycle memory), eclk per two 512-bit blocks per core; the same unverified in the same build | INFO; <= 72 | 70.53; 69.65 (measured before the one read stream was merged) | `make -C dv/top CFG=datacenter_rot_verify perf` (`test_vfy_perf`) |
| SHAKE256 with every queue VERIFY (16 queued 4 KiB jobs, 100-cycle memory), eclk per 1088-bit block per core inside a run / over the all-cores-busy window; read data valid; the same unverified in the same build | INFO (the 28 target is the cluster bench's) | 25.65 / 31.10, 85.1 %; unverified 25.39 / 29.40, 88.8 % (measured before the one read stream was merged) | `make -C dv/top CFG=datacenter_rot_verify perf` (`test_vfy_perf`) |
| inline unit with an engine stand-in answering at once: 64-byte SHA-256 APPEND packet, TLAST in to last digest beat out; back-to-back 4 KiB APPEND input rate | INFO | 32 aclk (64-bit: 45); 0.743 beats per aclk over 64 KiB (4 KiB buffer 0.534; the shared read port's bound is 0.5 sustained) | `make -C dv/unit/inline CONFIG=dc` (`test_inline_perf`) |
| inline path at the top level (`datacenter_rot_inline`): 64-byte SHA-256 APPEND packet on an idle engine, TLAST in to last digest beat out | INFO | 234 aclk | `make test-top-datacenter_rot_inline` (`test_inline_latency`) |
| inline path at the top level: 4 KiB SHA-256 APPEND packets back to back, `m_axis_tready` high, eclk per two blocks per core as `test_pair_perf` measures | <= 72 | 81.05 (worst core 116.96): MISS, first attempt (the 32 KiB packet buffer holds at most seven 4 KiB packets with their digest slots, so one of eight lanes idles) | `make test-top-datacenter_rot_inline` (`test_inline_perf`) |
| 64-byte HMAC-SHA-256 on an idle engine, 20-cycle memory, aclk from doorbell to the completion record's BRESP | INFO | 547 (Secure-boot: 554) | `make -C dv/top perf` (`test_hmac_latency`) |
| whole Datacenter-RoT top level, ASAP7 slow corner, aclk 500 MHz / eclk 400 MHz, ports 30 % in / 70 % out (minimum 30 ps / 0): worst setup slack, cells | >= 0 ps | aclk +191.3 ps, eclk +177.8 ps, hold +21.0 / +47.2 ps; 1,135,124 cells (135,532 flops) and 15 RAM macros, 168,519 um2 with the macros | `make synth` |

The cluster throughput figures are the mean interval between block starts over every block of
a 4 KiB job in the cluster unit testbench (the core unit testbench, `make -C dv/unit/core perf`,
gives the same 84 / 68 / 24). The top-level dual-lane figure counts the CORE_BLOCK handshakes
of each core in eclk while eight or more submitted jobs have not started. Synthesis is Yosys
with the slang frontend and `-noabc` into the ASAP7 cells, timed with OpenSTA before placement
(ideal clocks, no wire load, data pins only); no placement, routing or fast-corner run was
made.

## Release status

Release 1.0 is tagged `v1.0` (RTL of commit c7a691a). Its errata: ERR_CAUSE bits 3, 4 and 7
(causes of options neither shipped configuration builds) read 1 from the first aclk edge after
reset and cannot be cleared in the synthesized netlists of v1.0 (the Yosys front end read a
bit assigned only under reset as undefined); main assigns every cause bit each cycle and `make
elab` fails on any named signal the front end drives with an undefined constant.

Main carries, beside the next-release options behind their parameters, these changes in the
shipped configurations since v1.0: the kept CHAIN midstate and its release clear, the spill
credit, the one-record scrub rule, the lane-control split of the cluster, the error-cause fix,
a queue enabled again before its disable's descriptor reads returned, and the read-only engine
registers answering SLVERR to a write. In the inline option, which no shipped configuration
builds: the unit on the port reset, the ingress skid buffer's input offered only in an s_axis
transfer, and a packet classified in the cycle the port takes its first beat. The release
criteria on main:

- Every feature of the requirements is on main and tested at the top level; the next-release
  options that are incomplete are listed as such below.
- The known-issues list names no data corruption or hang in the shipped configurations.
- `make ci`: `bash .ci/run` on a clean clone of commit 2a9cf5f (whose RTL is this landing's;
  later commits change the README and move one m_axis monitor loop of the inline top-level
  tests into the base test, whose three users were run again and pass) with an empty HOME
  passed in 35 min with no other build beside it but a `make lint` in its first five minutes:
  lint PASS, elab PASS, 947 tests passed and 0 failed (6 known failures matched their
  patterns), coverage 99.2 % of the lines (8,689 of 8,757) and 99.0 % of the branches (4,209 of
  4,250) of `rtl/` and every test-plan cover point hit or listed, formal PASS (13 proofs and one
  cover run), mutants 30 of 30 at their expected result (1 waived).
- `make synth` (Datacenter-RoT) on this RTL: PASS, aclk +191.3 ps (an input-port path,
  `m_axi_bid` into the write DMA's completion count), eclk +177.8 ps (padding lane), hold +21.0
  / +47.2 ps; 1,135,124 cells (135,532 flops), 15 RAM macros, 168,519 um2 with the macros,
  before placement with ideal clocks. The netlist was timed twice: with the port budgets and
  minimum delays it first showed hold -8.9 ps from the asynchronous `inj_en_i` into its
  synchronizer, whose hold the SDC no longer checks (integration page); the second timing
  (`SYN_STA_ONLY=1`, the committed SDC) is the figure.
- `make gl-xcheck` and `make gl-smoke` on this RTL (the Secure-boot netlist, 378,028 cells,
  built from commit 5559a39, whose shipped RTL is this landing's): both PASS; from X in Icarus
  the 16 control outputs are known 32 to 96 aclk after both resets release, and test_smoke on
  the netlist in Verilator completes its SHA-256 and SHA3-256 jobs with digests checked against
  the model and OpenSSL.
- `make pnr` does not pass. Fifth run (every unit laid out again under the port budgets,
  minimum delays and reference pins): 28 of the 64 Secure-boot layout units routed clean (no
  unrouted net, no DRC, their own paths met at WC and BC after extraction; smallest margins
  setup +37.0 ps and hold +17.3 ps, both `core_ctrl`), none failed, 36 not finished (time); the
  assembled timing (`make pnr-sta`) fails at both corners by tens of nanoseconds, from the
  units without layout. Sixth run (the 36 others, largest and smallest first): `qm_fetch`,
  `cl_seq`, `core_sha2_sched`, `axi_mux`, `qm_desc_bank` and `cdc_out_fifo` routed clean,
  `key_load_arb` failed at clock-tree synthesis (setup violations at 539 endpoints, hold repair
  at the flow's buffer limit), `core_bbuf` was stopped in detailed routing (16,888 violations
  after the first iteration) and 28 were not laid out (time); 34 of 64 routed clean over the
  two runs (integration page, Layout units and results). Listed in Known issues, as the
  release criteria allow after two attempts.
- The full length sweep (`make -C dv/unit/cluster sweep`, 128-bit data) on this RTL (commit
  5559a39, whose cluster RTL is this landing's): 14 of 14 modes, 25,895 lengths, 0 errors, in
  2 h 47 min split over processes by mode on the shared machine (the SHA-384 process was ended
  after its mode's line and reports in that line only).

## Known issues

Tests that fail on main are listed in `dv/known_failures.txt`, each with the pattern of the
failure message it excuses and its reason; they stay in the suite, and a listed test fails
`make ci` when its failure does not match its pattern. Today: `test_vfy_session_fault` and
`test_vfy_tree_spill` (verify option); `test_inline_random` and `test_inline_perf` (inline
option); `test_masked_keys` and `test_masked_sessions` (masked option). The patterns were read
from the plain build (`make test`), while `make ci` takes its verdict from the coverage build;
each includes the error count of its failure.

Not built yet:
- Two TREE jobs on one core are built behind TREE_JOBS = 2 (off in both shipped
  configurations: not synthesized or timed, and the two-bank node stack changes the RAM macro
  list). With it a SHA-224/256 tree of fewer than 8 leaves shares a core with another tree; a
  larger SHA-224/256 tree still waits for an idle core, as the lane release of a paired tree is
  built in the tree sequencer but not requested by the cluster or dispatcher, so two 256-leaf
  trees do not share a core at the top level. The paths between the two contexts are not
  timed; bank 1's node-stack reads wait while its ECC-event queue holds a report, so a bank 0
  reporting on every cycle would hold bank 1 back (not tested).
- Next-release features, incomplete (off in both shipped configurations; Features lists what
  is built). Masked Keccak (`doc/units/masking.rst`, Not built): masked sessions and masked
  CHAIN/TREE (their masked flag gives DESC_INVALID); RAM_SHARE_BANK (share-bank parity errors
  are logged as RAM_STATE_BANK) and the share-bank injection. The key store's PRNG is seeded
  once per reset and never reseeded; in a masked build a CSR key load waits for that seed, so
  without entropy KEY_PENDING stays set; a CSR key is unshared in the staging register and the
  key-load FIFO until the store splits it; an unmasked job's FETCH joins the shares in the key
  store's beat path, whose AND gate may glitch when a stream changes from unmasked to masked;
  the key store is not in the leakage test; `hce_key_chk` has no assertions on the share-1
  ports; the key shares were not run through the `datacenter_rot` and `secure_boot` top-level
  tests, `make elab` or the cluster benches before the merge (the pre-landing CI run did).
  The inline path (`doc/units/inline.rst`): RECORD output, CQ records, the string cache,
  open-length jobs and the HALT policy not built (RECORD packets leave ABORTED); the throughput
  target is missed (Measured results); mixed-traffic shares not measured; the read-command
  routing's ready goes through a 16-way job-table lookup into the read DMA's ready (not
  timed); a command of the other source waits until its stream's commands in flight have
  ended (no-deadlock argued, not proven); a queue abort of the bound queue ends its inline jobs
  ABORTED (not tested); after an engine-only reset the unit's registers (profiles, INL_CTRL)
  are at their reset values: a packet whose first beat the port took before the reset keeps
  the profile of that cycle and is hashed once CTRL.enable is set again, and s_axis takes no
  beat until INL_CTRL.enable is set again; HMAC and KMAC packets held across an engine-only
  reset use their key slot as it is after the reset (the packet keeps the slot number only;
  not tested); a flush running at an engine-only reset whose packet table holds a job offer
  ends only once CTRL.enable is set again (read in the RTL, not tested); INL_POISON_CNT counts
  poisoned beats, not the packets that left with one as the registers page says (a packet with
  two poisoned beats counts 2; read in the RTL, not tested); a packet whose words the egress has
  all issued into its output leaves the packet table before its TLAST beat is taken, so
  INL_STATUS counts it out (and may read idle) while its beats still wait on m_axis, and the
  inline page gives neither that output's depth nor the read pipeline's latency; a first beat
  taken in the aclk after its bound queue halts is still hashed (the per-profile facts are one
  aclk behind the registers and the halted flags); `test_reset_under_traffic` fails in the
  inline build ("WVALID dropped before its handshake"; it is not in that build's subset, and it
  failed the same way before the unit moved to the port reset).
  Recomputation (`doc/units/verify.rst`): session staging and the save compare are not built,
  so a silent fault in one run of a verified session part is not detected and the LAST digest
  is wrong (`test_vfy_session_fault`); verified spilling TREE jobs hang
  (`test_vfy_tree_spill`); the one read stream keeps the copy at least 2 eclk behind only up to
  the sequencer; a copy whose reads diverge from its primary's ends DATA_ECC, not ST_FAULT; a
  primary that ends alone early in a TREE/CHAIN job can wait for its copy until the compare
  time-out (VERIFY_TIMEOUT 0 would hang it); the fork (`hce_vfy_fork`, about 2,200 flops of
  follower buffers) is not synthesized or timed and has no unit bench; not covered at the top
  level: a queue abort between the primary's and the copy's take (random timing only), the
  compare time-out, an ST_RETRY of the primary's run, a kill of a verified SAMPLE, CHAIN or MAC
  job in the middle.
- Masked Keccak: the leakage test is register-level (values and transitions at named cycles) and
  cannot see glitches; a chi without fresh randomness is caught only through the round-23 bank
  transition; with 28k bit tests at +-4.5 a leak-free design fails on about one seed in six (the
  fixed seed passes; at 2,000 runs the largest abs(t) is 3.99); the PRNG was not
  checked against Trivium test vectors; cells and 400 MHz timing of the masked core are not
  measured (about 16,000 extra flops per core). The entropy time-out counts waits over the
  whole job, not consecutive waits; ERR_CAUSE_ENTROPY events within 8 eclk merge into one; a
  core due a reseed keeps the seed grant while the entropy FIFO is empty, so other cores'
  requests wait behind it. The entropy port's ENT_W = 32 word pairing in `hce_cdc` is built by
  no shipped configuration; the `cdc_ent` unit suite (`make test-cdc_ent`) builds it and checks
  pairing order, back-pressure and reset (no checker on `hce_cdc`'s own 32-bit entropy port).
- Recompute option: the compare FIFOs are flops (about 40,600 cells per channel, four channels),
  to move into two-port RAMs; the silent-fault XOR after the round adders is not timed; a
  mismatch that cuts a burst keeps the output arbiter locked on the channel until both runs end;
  the one read stream's no-deadlock argument is reasoning only; a VERIFY build with fewer than four
  cores is not linted. An ST_RETRY caused by the copy reports the primary's core; the placement
  is greedy (the primary's target is fixed first); the selection's copy-target path and the
  hold over the age matrix are not timed (`make synth-disp` with VERIFY not run); under VERIFY
  the dispatcher checker's `a_pair_first` is off and `a_lanes_shadow` is a subset check; a
  STATUS word that closes an open burst is not held for compare-FIFO room; `hce_job_t` is 28
  bits wider in every build (constant zeros in the shipped configurations).
- Inline unit: not synthesized or timed (the packet table's release calculation and the hash
  reader's merge stage are the likely 500 MHz paths), nor is its engine-reset boundary
  `hce_inline_erst` (about 1,200 AND gates mask the profiles in the cut window; no unit bench,
  the top-level `test_inline_ereset` covers it); a flush waits for the STATUS word of every taken job, so it never ends if the
  engine stops without an engine abort; its error-record type is its own, not the RAS record;
  its bench and engine stand-in were written by the unit's designer. A flushed STREAM_TID
  packet ends with an ABORTED null beat while its record keeps STREAM_TID; the profile
  registers (4,096 flops) are not synthesized; the stream checker is bound on `hce_inline`'s
  ports, which `hce_top` wires straight through; the stream ports are on `hce_top` in every
  configuration (tied off with INLINE_EN = 0).

Measured misses and weaknesses:
- Two SHA-2 rounds per cycle (`datacenter_rot_2r`, an option, not a shipped configuration) miss
  eclk 400 MHz by 12.1 ps for the cluster (`make synth-core SHA2_RPC=2`, third attempt with the
  parity pipeline; best period 2.512 ns; the first two attempts -457 ps): the failing paths are
  the tree sequencer's leaf address add from the job port (-12.1 ps) and two bits of the
  padding unit's session context (-4.0, -0.4 ps); the core's own two-round paths meet 400 MHz
  (+14.9 ps). The parity pipeline opens a window: a flop upset of a, b, e or f in the cycle
  after a round writes it goes into the parity and is not caught (the next round has already
  read the flipped value). With the option only the listed subset of the top-level tests runs
  (`make test-top-datacenter_rot_2r`), and `test_chain_perf` prints PASS against the 2,500
  target there instead of INFO.
- Midstate parity: a second midstate
  error in one job is tested at cluster unit level only (the CSRs can not re-arm the injection
  within one step), and a flip between the cluster's check and the CORE_INIT read is caught by
  the state bank's parity (a job retry), tested at core unit level only.
- SHA-512 and SHAKE256 chains miss their per-step targets on Datacenter-RoT after the second
  attempt: SHA-512 93.1 against 92 eclk, SHAKE256 32.5 against 32 (`make -C dv/top perf`,
  `test_chain_perf_var`, `test_chain_shake_perf`). SHA-512, traced: a later job's head is
  its template read plus one block of padding (57 eclk) and the tail after the last block is
  31, so a job takes 1,395 eclk against 1,380. Not built: the next job's template read and
  padding overlapped with the previous job's tail, or a shorter tail. SHAKE256: a later job
  starts from the midstate the core kept (head 52 eclk), but each core's first job waits for its
  restore behind the other cores' (head 132). Releasing the padding during a midstate restore (step 0's block
  framed while the state is restored) tripped the cluster checker's rule `a_no_write_ready`
  (a padding write into a lane half the core had not captured) in `test_cts_ctx_reads`,
  `test_chain_faults` and the cluster bench's `test_cluster_chain`; it was withdrawn and the
  cause is not traced. A kept CHAIN midstate is zeroed by a release CORE_CLEAR before any other
  job starts on the core, or after 256 idle cycles without an offer: the evicting job waits a
  few eclk, a cluster holding a kept midstate is not clock-gated until then, and lane 0's
  padding count base is not cleared by it (`make -C dv/unit/cluster`, `test_cluster_mid_zero`).
  No test places the Keccak patch's own parity check deterministically, and no
  core-unit test drives the wide patch (covered at the sequencer, cluster and top levels). The
  dispatcher's count of a midstate ST_RETRY (`hce_disp_win`, DET_PAR_MID_BIT) can no longer be
  reached from the cluster. Module sizes: the lane control is split into `hce_cluster_lanes`,
  `hce_cluster_ctrl` and `hce_cluster_state`; `hce_cluster` has 546 lines of logic and
  `hce_cts_tree` 635 (not split); `hce_cluster_cts` keeps separate instance lists for one and
  two tree contexts; Verilator reports UNOPTFLAT in `hce_cluster_cts` (`gen_tree1` error-status
  chain) outside `--lint-only`.
- Area: the block-buffer patch of the direct chain feedback is 33,503 cells against 5,145
  without a patch (`syn/synth_unit.sh hce_core_bbuf`; 37,488 before the rotated form); cutting
  it further needs the counter windows written before the CORE_INIT (a chain sequencer and
  controller change, not built). `make cluster-area` measured 210,856 cells per cluster before
  the cut and was not re-run after it; `make synth-core` (one round) was not run on this RTL.
  The stack map stays in flops (it compares every adjacent pair in one cycle); the chain
  sequencers' HMAC digest buffers (768 flops per cluster) were not examined.
- Idle clock gating: a cluster with node-stack scrubbing enabled is never gated (the scrubber's
  timer is not on the free clock); the gate's test enable is tied low; the gate is a layout unit
  of its own (`cl_cg`: the ICG cell and its enable timed), but the gated clock's tree to the
  cluster's flops is in no layout unit, so `make pnr` has not timed the gated clock.
- Spill: the spill credit is never held at the top level: even with the spill BRESPs held by
  the memory until five of a core are due and every core spilling at once, no core has more
  than 2 spill bursts owed a BRESP (a core spills only while no parent is pending and a fill
  waits for its own burst's BRESP), so with one tree per core the credit cannot hold a header;
  `test_tree_spill_credit` checks every output and that no spill burst waits at the write
  DMA's head, and prints the most owed spill bursts per core as INFO (2 on both shipped
  configurations); in its runs spill bursts were at the head for 346 and 78 cycles and none
  waited there, so that check has not yet seen a wait; the credit is shown at unit level (`test_wdma_spill_two_cores`). A spill header passed through a VERIFY compare
  channel is not counted toward its core's credit; the credit compare on the arbiter's request
  path is not timed. A fill may hold one node-stack entry above the on-chip limit until its
  combine. The number of spill bursts of a paired tree is checked by accounting (bursts equal
  reads, at least the depths the limit forces), not against a model of the paired schedule,
  which depends on timing.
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
- Queue re-enable: between an early re-enable and the return of the descriptor reads of the
  disable, SQ_HEAD still shows its value from before the disable, so the queue's STATUS bit 1
  (SQ head against SQ_TAIL) can read wrong in that window if software rings the doorbell
  before the ring reset; no checker asserts that no descriptor read is issued while the reset
  is pending (the bound check covers grants); the top-level halt variant does not check that
  the halt dropped a granted descriptor (the unit test does).
- After a failed completion-record write, the completions released while the CQ was closed are
  only in the error log; software rewrites CQ entries CQ_TAIL..CQ_TAIL+3 before the restart
  (programming guide).
- Scrubbing: each scrubber holds one uncorrectable find; a second one found meanwhile waits for
  a later pass and gives no record if rewritten, or its slot invalidated, zeroized or freed,
  first (counted in UNCORR_CNT only); a held word
  that stays live and is never read or rewritten (an unused word of a valid context slot, a
  key never used) is never logged, only counted on every pass, and delays that RAM's other
  finds; the job-seen register keeps one word, so two job-read bad words of the read or
  descriptor buffer can give a second record for the first at its rewrite; a user read that
  ends another way (an aborted job) drops the find; a full scrub pass of the Datacenter-RoT
  context store is long, so its unit test covers scrubbing under traffic with a test of its
  own.
- SAMPLE: at Secure-boot the sampling rate is 30.58 / 39.89 eclk per block (INFO; its 64-bit
  write path with 2 outstanding writes is slower than one core's coefficient output); the
  four-core matrix figures look bound by the shared output path (read from the figures, the
  output path's occupancy was not measured); the cluster unit bench has no SAMPLE test (SAMPLE in the cluster is tested at the top
  level).
- Test gaps: the read-only register tests (`test_ro_writes`, unit `test_eng_ro` and
  `test_csr_rw`) check SLVERR and an unchanged value on an idle engine; `test_csr_rw` does not
  compare the read-back of registers whose value follows inputs (global and per-queue
  STATUS). A job's error-log record follows its completion record's BRESP, while software
  may already pop the completion from memory; `test_queue_abort` and `test_bus_errors` read
  the log after the BRESP handshake of every record, but the session, context and lane tests'
  check (`settle_writes`) waits for the memory to send every response plus a fixed 50 cycles.
  Top-level tests fail at time 0 with the random-start seeds `SEED=3` and `SEED=4` (checkers
  such as `hce_arb_chk` and `hce_axil_chk` sample the random initial state before the first
  reset; a power-on reset at time 0 in the environment tripped `hce_disp_chk`'s
  `a_ras_no_drop` at the default seed and was withdrawn); CI runs the default seed. The write DMA bench's check that the spill
  credit held a burst runs in the main configuration only (with 2 outstanding writes no core
  reaches 5 owed spill bursts there). `test_retry_wait_abort` runs on Datacenter-RoT only (Secure-boot has two queues,
  too few to hold the retry waiting; the test prints that as INFO). `hce_axi_rsp_route` has no
  bench of its own (covered through the wdma and rdma benches and the top level).

Sign-off and physical design:
- Coverage (`make coverage`, in `make ci`): one test-plan cover point has no hit and is listed
  in `dv/known_coverage_gaps.txt` with its reason: DMA_SPILL_READ_ORDER, a spill read held for
  its write's BRESP, which no top-level fill needs (`test_tree_spill`; the hold is checked by
  the unit test `test_rdma_spill`). The other five points listed before (spill reads, bus reset
  under traffic, SAMPLE WRITE_BUS) were rewritten from the specification and are hit in the
  Datacenter-RoT coverage build of their tests; the whole `make coverage` was not run on the
  merged RTL before this landing. Verilator 5.052 does
  not count an if/else or case arm whose statement is a `return` (61 arms, listed as NOT
  MEASURED in the report); files with only instances and continuous assignments have no
  coverage point (listed as STRUCTURAL); code in a generate branch that no build elaborates is
  not counted. `CTS_CTX_READS` counts CHAIN/TREE jobs that ended OK, not the context-store READ
  requests. The `UC1_BOUNDARY_LENGTHS` bins are merged over both configurations.
- CI time: `make ci` took 34 min 42 s in `bash .ci/run` on this machine with no other build
  beside it but a `make lint` in its first five minutes, against the half hour it aims at (on a
  machine shared with the length sweep, the layout run and a gate-level build it took 160
  minutes, over CI's 120-minute limit). The top-level suites in the coverage build are the long
  pole (the Datacenter-RoT suite 23.5 minutes).
- `make pnr` does not pass after six runs. The fifth run laid out every unit again (the port
  budgets, the minimum delays and the reference pins changed every unit's constraints; the 35
  units routed clean on v1.0 under the earlier 20 % delays are not counted): 28 of the 64
  Secure-boot layout units are routed clean (no unrouted net, no router DRC violation, their
  own paths met at WC and BC after extraction; smallest margins setup +37.0 ps and hold +17.3
  ps, both `core_ctrl`), none failed a check; `cl_seq`, `core_sha2_sched`, `key_load_arb`,
  `qm_fetch` and `tree_tmpl_ram` were in layout and 31 were not laid out (time), among them
  every unit over 5,000 cells (list on the integration page). On this machine the layout
  speed was the limit: 4 to 15 minutes for a unit of up to 2,000 cells at a load of 15 to 22.
  The assembled timing of the top level (`make pnr-sta`, 26 routed units with their
  parasitics, 38 from their synthesis netlists) fails at both corners (WC setup -37,786.3 ps,
  hold -38,415.3 ps): the cluster's clock gate drives the clock pins of every cluster unit that
  has no layout through one unbuffered net, and the reset synchronizers drive unbuffered reset
  pins, so the figure says nothing yet about cross-unit paths; it needs every unit laid out.
  A sixth run laid out the 36 units the fifth had not finished, the largest and the smallest
  first, two at a time: six more routed clean (34 of 64 over the two runs), `key_load_arb`
  (4,125 cells, 2,642 port bits) failed at clock-tree synthesis with setup violations at 539
  endpoints and the hold repair stopped at the flow's buffer limit (no second attempt with its
  RTL or budget changed), `core_bbuf` (33,403 cells) was stopped in detailed routing with
  16,888 violations after the first iteration after 3 h 25 min, and 28 units (among them
  every unit over 5,000 cells but `core_bbuf`) were not laid out; the assembled timing was not
  run again.
  19 routed units have port-to-port (feedthrough) paths with negative slack against the default
  budgets (worst -531.1 ps, `cl_seq`): such a path has no budget of its own in a unit and is
  judged only by the assembled timing. Budgets: inputs 30 % and outputs 70 % of the period by
  default, the unified core's round loop split by the core's lines of `syn/pnr/units.txt`
  (checked by hand against `hce_core`'s connections, not by a tool); the glue levels' own
  logic is in no unit's budget. Minimum delays 30 ps at inputs (the smallest clock-to-Q of an
  ASAP7 flop at BC) and 0 at outputs, from the clock's arrival at one register of the unit
  (`-reference_pin`). report.py reads max slew and max capacitance counts but does not fail on
  them, and its DRC figure is the router log's last violation count. The flow lets
  `hce_core_rom` (inferred as a 16,384-bit ROM) past its memory limit for that one unit.
- The full cluster sweep (`make -C dv/unit/cluster sweep`, every length within 9 bytes of every
  block or rate boundary up to 8 KiB, every mode, 128-bit data) ran in full once, on commit
  92f009f and on main's RTL (commit 5559a39), 14 of 14 modes, 25,895 lengths, 0 errors each
  time; on the v1.0 RTL 13 of 14 modes with 0 errors (22,438 lengths), SHA-256 unfinished. It
  stays outside CI because of its run time; CI runs a deterministic sample of it.
- `make synth` (Datacenter-RoT) on main's RTL: 1,135,124 cells (135,532 flops), 15 RAM macros,
  setup met at both clocks (aclk +191.3 ps from `m_axi_bid` into the write DMA, eclk +177.8 ps
  in the padding lane), before placement with ideal clocks (syn/sta.tcl: a propagated clock through each cluster's clock gate drives every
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
- Error-log and document gaps found while correcting the pages: a KEY_ECC or DATA_ECC record
  of a job carries address 0 (its detail is 0), not the key slot or read-buffer word; the write
  DMA page's error-log table has no FAULT row (the recompute page has it); the recompute page
  types the engine words 0x74-0x7C "RO, 0" while a read of them answers SLVERR.
- Verilator resolves `$past` of a generate-local signal to the first instance: a checker must
  not use it that way (the completion-writer checker keeps a registered copy instead).
- Documentation is reStructuredText; docutils 0.19 parsed every page without an error or a
  warning apart from Sphinx's `toctree` directive and `doc` role in an earlier revision; no
  Sphinx build was run, and no make target runs the docutils check.
