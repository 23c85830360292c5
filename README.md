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
  entry's phase; up to 4 spill bursts per core in flight, a spill burst that waits for room
  parked so later AWs pass it; AXI port mux with whole-burst W arbitration and one response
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
  per job, then held in the core's midstate store for SHA-2 and Keccak alike); SHA-224/256
  chains use the direct feedback path: each step after the first is one CORE_INIT that patches
  the lane's block-buffer image from the previous digest in H and the counter, then one
  CORE_BLOCK (71 eclk per paired step); two SHA-256 chains pair on one core in lockstep, a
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
  step runs (counted as corrected), two groups or a repeat end the job STATE_PARITY (log RAM
  RAM_MIDSTATE); injection through the INJECT registers.
- SAMPLE jobs (rejection sampling, next-release feature, FEAT_SAMPLE): SHAKE128/256 of a seed
  cut into g-bit candidates (g = 4, 8, 12, 16, 24, least significant bit first), masked to w
  bits and kept below a programmable q; N = 1..1,024 little-endian coefficients of 2 or 4
  bytes; optional FIPS 204 eta maps; ML-KEM SampleNTT, ML-DSA RejNTTPoly and RejBoundedPoly.
  One sampler per cluster between squeeze and output takes one squeeze word per eclk, and the
  XOF stops once N are kept.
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

## Build and test

The test command is `make ci`: lint, test, elab, formal and mutants in one parallel make run
(`JOBS`, default nproc), then each target's verdict; it fails when any of them fails. `bash
.ci/run` checks the EDA tools of the machine (Verilator 5 with verilator_coverage, slang, Yosys
with read_slang, SymbiYosys with yices, eqy, Verible), installs missing distribution packages
(make, gcc, perl, openssl, python3-venv) with apt-get and `dv/requirements.txt` into `.venv`,
and runs `make ci`; a missing tool fails it.

- `make lint`: Verilator -Wall and slang on both configurations and every module alone,
  Verible's format and line-length check, gcc on `sw/`.
- `make test`: every unit bench and the top-level pyuvm suites on both configurations, fixed
  seeds, assertions on; `dv/known_failures.txt` lists the tests that may fail (none today).
- `make elab`: Yosys reads the whole design per configuration (no latch, loop, undriven or
  multiply driven net).
- `make formal`: the SymbiYosys proofs of `dv/formal`, all by k-induction (arbiters, key-load
  arbiter, synchronous and asynchronous FIFO, credit counter, scrub controller, the
  dispatcher's ordering matrices, the completion writer's in-order CQ tail, the two-round
  SHA-2 control); each property is also a bound SVA checker in the unit or top-level benches.
- `make mutants`: the 30 deliberate one-line faults of `dv/mutants/mutants.tsv`, each applied to
  a copy of the tree and run against its test (a build error or time-out is not a kill).
- `make coverage`: every suite rebuilt with Verilator line and cover-point coverage, merged, a
  per-folder table of `rtl/` and the test plan's cover points in `build/cov/report.txt`; it
  fails below 90 % or on a point without a hit unless `dv/known_coverage_gaps.txt` lists it. It
  is not part of `make ci` yet (Known issues).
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

Wall-clock times on this machine's 8 cores while other builds shared it (upper bounds): `make
lint` 204 s, `make elab` 45 s, `make formal` 80 s, `make mutants` 75.6 minutes summed over its
rows (run in parallel in `make ci`); the `make ci` time of the last run is in Release status.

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
| one core cluster, ASAP7 slow corner, eclk 400 MHz: worst setup slack / cells | >= 0 ps | +528.7 ps / 88,335 cells, measured before the chain and tree sequencers and the MAC passes were added (not re-run; `make synth` gives 140,393 to 141,913 cells per cluster now) | `make synth-core` |
| queue manager (8 queues), ASAP7 slow corner, aclk 500 MHz: worst setup slack / cells | >= 0 ps | +95.5 ps / 135,276 cells | `make synth-qm` |
| dispatcher (4 cores, window 16), ASAP7 slow corner, eclk 400 MHz: worst setup slack / cells | >= 0 ps | +889 ps / 39,602 cells | `make synth-disp` |
| key store (16 keys, 4 cores; RAM model as flops), ASAP7 slow corner, eclk 400 MHz: worst setup slack / cells | >= 0 ps | +1,085 ps / 58,052 cells (11,887 flops), after the key beat path was registered | `make synth-key` |
| padding unit with its key port, ASAP7 slow corner, eclk 400 MHz: worst setup slack / cells | >= 0 ps | +902.4 ps / 10,470 cells | `make synth-pad` |
| key beats of FETCH streams, 64-byte keys, every cluster at once | INFO | 32 beats in 36 eclk (4 clusters), first beat 4 eclk after the FETCH, then one per eclk | `make -C dv/unit/key` (`test_key_perf`) |
| 16 SHA-256 chains of 15 steps, one cached midstate, eclk from the first CHAIN dispatch to the last STATUS word | <= 2,500 | 2,372 (71 eclk per paired step, block to block; before the direct feedback path 3,037) | `make -C dv/top perf` (`test_chain_perf`) |
| the same 16 chains with the feedback at byte 0 / at the end of the template; 16 SHA-512 chains (86-byte template, 64 feedback bytes); 16 SHAKE256 chains | INFO | 2,372 / 2,372; 7,189; 7,534 (Secure-boot: 9,155 target job, 9,149 / 9,126, 28,281, 21,036) | `make -C dv/top perf` (`test_chain_perf_var`) |
| 8 SHAKE256 chains of 15 steps, eclk (per step per lane) | INFO | 1,789 (59.6), before the Keccak midstate store 3,756 (125.2); Secure-boot 2 chains 1,634 (54.5) | `make -C dv/top perf` (`test_chain_shake_perf`) |
| 4,096-leaf SHA-256 tree (two-block node template), eclk per node; share of blocks run paired | <= 90; >= 90 % (specification targets, tree sequencer page) | 84.7; 99.7 % (before the pairing 160.5; 0 %); Secure-boot 1,024 leaves 85.3; 99.1 % | `make -C dv/top perf` (`test_tree_perf`) |
| 4,096-leaf SHA-256 tree, one-block template after a cached midstate (22 address bytes, two 16-byte children), eclk per node; paired share | INFO | 49.1; 99.7 % (Secure-boot 49.4; 99.1 %) | `make -C dv/top perf` (`test_tree_perf`) |
| interleaved SHA-256 sessions over both lanes of a core, every part restored and saved, eclk per part | INFO | 47.2 Datacenter-RoT (46.5 before the save/restore core hold was narrowed; pairing fell from 31.0 to 20.7 %), 176.0 Secure-boot (178.1 before) | `make -C dv/top perf` (`test_ctx_dual_lane`) |
| first context save after reset, Datacenter-RoT (the store's sweep ends at 4,169 eclk) | INFO | 346 eclk | `make -C dv/top TESTCASE=test_ctx_early` |
| parity retry beside other jobs: first attempt's BRESPs back after ST_RETRY / retry hold / other jobs' words passed meanwhile / their longest wait | INFO | 961 / 962 eclk / 53 / 0 eclk (Secure-boot hold 490 eclk, one core) | `make -C dv/top TESTCASE=test_retry_pass` |
| SAMPLE: eclk per SHAKE128 rate block while sampling, N = 1,024: SampleNTT (2-byte) / RejNTTPoly (4-byte) | <= 28 | 26.00 / 27.47 (Secure-boot INFO: 30.58 / 39.89) | `make -C dv/top perf` (`test_sample_perf`) |
| SAMPLE: ML-KEM-768 matrix A (9 SampleNTT polynomials) / ML-DSA-65 matrix A (30 RejNTTPoly) over the queues, aclk / eclk; eclk per polynomial per core | INFO | 1,168 / 935, 329.1; 5,904 / 4,723, 594.0 (Secure-boot 2,192 / 1,753, 183.8; 10,208 / 8,167, 266.2) | `make -C dv/top perf` (`test_sample_perf`) |
| 64-byte HMAC-SHA-256 on an idle engine, 20-cycle memory, aclk from doorbell to the completion record's BRESP | INFO | 547 (Secure-boot: 554) | `make -C dv/top perf` (`test_hmac_latency`) |
| whole Datacenter-RoT top level, ASAP7 slow corner, aclk 500 MHz / eclk 400 MHz: worst setup slack, cells | >= 0 ps | aclk +433 ps, eclk +90 ps, hold +27 / +17 ps; 922,141 cells (124,280 flops) and 11 RAM macros, 144,152 um2 (measured on the integrated design before the two module splits and the chain sequencer's early pass offer landed) | `make synth` |

The cluster throughput figures are the mean interval between block starts over every block of
a 4 KiB job in the cluster unit testbench (the core unit testbench, `make -C dv/unit/core perf`,
gives the same 84 / 68 / 24). The top-level dual-lane figure counts the CORE_BLOCK handshakes
of each core in eclk while eight or more submitted jobs have not started. Synthesis is Yosys
with the slang frontend and `-noabc` into the ASAP7 cells, timed with OpenSTA before placement
(ideal clocks, no wire load, data pins only); no placement, routing or fast-corner run was
made.

## Known issues

Tests that fail on main are listed in `dv/known_failures.txt`; they stay in the suite and do
not fail `make ci`. Today: `test_chain_perf` at Datacenter-RoT (the chain target, below).

Not built yet:
- A TREE job runs on lane 0 of its core only: the architecture's second lane working on
  independent nodes of the same tree is not built (dual-lane share 0 % in `test_tree_perf`;
  the core's lane 1 stays idle while a tree runs, as a TREE job owns its core).
- Keccak CHAIN and TREE passes restore the midstate from the context store on every pass (25
  state words, the byte count and the metadata); only SHA-2 passes reload it from the core's
  midstate register without a context-store read.

Measured misses and weaknesses:
- Chain target missed: 16 SHA-256 chains of 15 steps with one cached midstate take 3,037
  eclk against the requirement's 2,500 (`make -C dv/top perf`, `test_chain_perf`), 101.2
  eclk per step per lane with 99.6 % of the blocks paired, against the architecture's budget of
  72 eclk per paired step. Per step, beyond the 68-cycle paired block: the digest copy and the
  feedback of both lanes through the squeeze unit, the pass hand-over and the padding unit's
  16 cycles of block-buffer writes for the two lanes, none of which can overlap the block,
  because the next step's block depends on this step's digest. Two attempts were made: the
  first design (3,177 eclk) and an early offer of the next pass with only the words that carry
  feedback bytes held back (3,037); what is left is the squeeze unit's feedback of the two
  lanes one after the other and the padding unit's one-lane-per-cycle block-buffer writes.
- The RAS of the chain path: the core's 512-bit midstate register has no parity, so an upset in
  it corrupts every later step of the job unseen (the state bank's lanes carry parity).
- Spill: at most two spill bursts per core are in flight in the write DMA, and a spill AW that
  waits for room holds the write DMA's later AWs. The node-stack scrubber also reads free
  entries, so a double-bit word left by a killed job gives a no-job error-log record.
- Key store: a load or zeroize that waits for the holders of its slot holds every later load
  and zeroize behind it (one operation at a time, as specified); a KMAC job fetches its key
  when its padding starts, so the key beats (and a load of that slot) wait while the
  customization string is read; key bytes stay in a key-load FIFO entry until a later load
  overwrites it; the sideband port's `key_ready_o` depends combinationally on `key_valid_i` and
  the slot index (a few gates). KEY_PENDING is not observable at the top level in the tests
  (a pending slot with no holder lasts about 9 eclk).
- A CHAIN lane whose partner lane runs a HASH job waits up to 128 idle core cycles for it at a
  block boundary (the join wait that keeps two chains in lockstep).
- Engine-only reset (`eresetn`): a request that the AXI4 port guard acknowledges; it needs aclk
  running, the engine domain enters reset after the handshake (up to 24 aclk with the port
  ready), and there is no time-out if the interconnect never takes owed W beats. AXI4-Lite: the
  edge where the internal reset asserts is still a reset-domain crossing for the AXI4-Lite port
  registers, and an access whose B or R register stays occupied for the whole reset window runs
  normally after the release instead of answering SLVERR.
- A failed completion-record write closes that queue's CQ until the queue is disabled and
  enabled again (a restart does not reopen it); later completions of the queue are logged and
  not written.
- A retried job's first DATA word waits at the head of the output FIFO until every BRESP of the
  first attempt is back, which holds back other jobs' words for that time.
- While a cluster saves or restores one lane's context, the other lane's next core command
  waits (up to about 50 eclk per part). After reset the context store takes no request for
  NUM_CONTEXTS x 64 eclk (4,096 at Datacenter-RoT) while its RAM is zeroed.
- The core cluster grew from 69,357 to 88,335 cells with the session paths (`make
  synth-core`) and to about 141,000 cells with the chain and tree sequencers (two template
  buffers, the tree's 256-byte template buffer and stack map), the key port and the MAC passes
  (`make synth`); the growth was not analysed unit by unit, and `make synth-core` was not re-run.
  The whole top level meets eclk by +90 ps only: its worst path runs from the key store's beat
  FIFO through the cluster's key port into the padding unit's byte counter.
- Scrubbing: a double-bit word that a scrubber finds before a job reads it gives two error-log
  records (the scrubber's no-job record and the job's); the top-level scrub rows flip single
  bits only; a full scrub pass of the Datacenter-RoT context store is long, so its unit test
  covers scrubbing under traffic with a test of its own.
- Test gaps: no unit bench for the engine registers or the engine RAS event collector (RAS_DROPPED
  is never provoked, JOBS_DONE has no test, nor RAS_DROPPED's bit of the key-store and
  node-stack sources); a retried job aborted while it waits for its retry is not reached by any
  test; sessions with bus errors and the operation mismatch of CTX_INVALID are not tested at
  the top level; the CHAIN/TREE tests do not check a spill entry's bytes, the exact number of
  spill bursts, the exact word address in a STACK_ECC detail or the context-store reads per
  pass, and no test injects into a context that holds a CHAIN/TREE midstate; the KEY_* statuses'
  detail field is not specified and not checked; the error-log drain of the lane tests pops one
  record too many after an overflow (the overflow itself is reported as an error first).
- The complete cluster length sweep (every length within 9 bytes of every block or rate
  boundary up to 8 KiB in every mode, `make -C dv/unit/cluster sweep`, about three hours) is
  not in CI; CI runs a deterministic sample of it, and the sweep to 2 KiB passed once.
- Timing: all figures are before placement; `make synth` keeps every unit as its own module
  (optimization does not cross unit boundaries) and times the RAM macros with the platform's
  fakeram figures; its worst paths are an AXI BID input into the write DMA's job completion
  (aclk) and the key store's beat FIFO into a padding unit's byte counter (eclk). No placement, routing, fast corner or hold-after-CTS figures exist.
- Later sign-off targets of the requirements are not in the build yet: coverage (90 % lines
  and branches and the test plan's cover points), formal in CI (`make formal` proves the
  arbiters, synchronous FIFO, credit counter and scrub controller but is not part of `make
  ci`), the 30 mutants and `make pnr`.
- Documentation is reStructuredText; docutils 0.19 parses every page without an error or a
  warning apart from Sphinx's `toctree` directive and `doc` role. No Sphinx build was run, and
  no make target runs the docutils check.
