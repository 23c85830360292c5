Test plan
=========

Scope
-----

This plan covers the whole block at its top level (``hce_top``) and names one cover point for
every use case, corner case and measured target of the requirements. Unit testbenches exist only
for the hardest units and are described with those units. Each cover point says where it is
closed: *implemented test <name>* when a test in ``dv/top`` exercises and checks it, *unit test
<name> (dv/unit/<unit>)* when a unit testbench does (at that unit's ports, where the top level
has no port that shows the point), *planned* when no test does yet. A planned point is open
work, not a pass.

Environment
-----------

The top-level testbench is pyuvm on cocotb with Verilator, assertions on (``--assert``), and
every register started from a random value (``--x-initial unique`` and ``--x-assign unique``
with Verilator's random reset at run time, ``+verilator+rand+reset+2``, seed ``SEED``). Each
test runs in its own simulator process, so every test starts from random register contents.

* ``hce_axi_mem`` / ``hce_mem_agent``: the AXI4 memory, built on cocotbext-axi's memory and
  channel drivers. cocotbext-axi's ``AxiRam`` answers one burst at a time with no latency
  control and can only answer SLVERR, so the agent replaces its request loops: any number of
  outstanding bursts, per-burst random or fixed latency, reordering across IDs (same-ID order
  kept), interleaved read beats, random backpressure on all five channels through the channel
  pause generators, and SLVERR or DECERR per beat on chosen address ranges (an erroring write
  leaves memory untouched). It checks every request against AXI4 and the port rules of the
  block (INCR, full-width beats, no 4 KiB crossing, fixed cache, prot, lock and qos values,
  WLAST placement). An erroring read beat carries zero data, or (in ``test_bus_errors``) random
  data with every byte non-zero, since AXI leaves the data of an error beat undefined.
* ``hce_csr_agent``: cocotbext-axi ``AxiLiteMaster``; any error response on a defined register
  fails the test.
* ``hce_driver`` (a ``uvm_driver``): acts as the host driver. It keeps a list of requests per
  queue above the ring (a full queue never holds back the others), places SQ and CQ rings
  (random sizes, 64- and 16-byte aligned, anywhere in the 48-bit space), writes 64-byte
  descriptors, rings the SQ-tail doorbell (coalesced, random delays), waits on ``irq_cq_o`` or
  polls, pops records by phase bit and writes the CQ head (optionally held back to fill the CQ).
  It watches every AXI write: a CQ record must be one whole 16-byte record, in ring order, with
  the phase of its pass, AWID class 1 with the queue index, never into a slot software has not
  freed, and never before the BRESP of its job's data writes; any write outside a live
  destination buffer or a CQ ring is a stray write. Interrupts: on an interrupt-driven queue
  every record that must raise ``irq_cq_o`` (a job with the irq flag, and every completion the
  queue manager writes without running the job) is followed by it within 400 cycles; on a
  polling queue ``irq_cq_o`` may rise only within 1,000 cycles of such a record.
* ``hce_tlm`` (``dv/model``): the transaction-level model written from the specification. It
  predicts every completion (tag, SQ index, status, output byte count, detail of DESC_INVALID
  and DESC_BUS, reserved bits; tag 0 for DESC_BUS and DESC_ECC and for ABORTED of such a
  descriptor, in the record and in its error-log record), the output bytes (through
  ``hce_hash_model``), DESC_INVALID with its detail code from descriptor validation (every
  check of the queue manager's specification), the bus error statuses from the memory's error
  map, the halt policy, the interrupt expectations, the error-log record of each non-OK
  completion and the reset value of every register. Sessions: a context-store model
  (``HceCtxStore``) of NUM_CONTEXTS slots (valid, algorithm, operation, absorb or squeeze
  phase, every byte absorbed so far with N and S, the XOF bytes already output) predicts FIRST,
  update, LAST and SQUEEZE parts as the interface specification's Sessions rules give them
  (a fixed-output LAST saves nothing, an XOF LAST saves its squeeze position), CTX_INVALID and
  CTX_ECC with the slot as detail, the valid bits and the RAM_CTX event counts; each output is
  one one-shot computation over all bytes of the session (a squeeze part's output is the
  longer XOF stream sliced at the saved position). The parts of one context are predicted in
  the order the engine runs them: SQ order on one queue; a part on another queue is submitted
  only after the previous part's completion. The environment reads FEATURE after every reset:
  with bit 7 (multi-part sessions) set the model predicts session parts this way in every
  test, else UNSUPPORTED; the session tests require the bit. CHAIN and TREE (the contract's
  Descriptor rules): the decode rules (detail 14 for the parameter rules), the midstate restore
  checks against the context-store model (valid, absorb phase, op HASH, the job's algorithm,
  no partial-block bytes; a CHAIN or TREE job saves nothing), every step's patched template
  T_i (feedback, then the counter; the counter wins) and its output, the tree's root by the
  contract's stack evaluation (``hce_hash_model.tree``) with each node's message, height and
  index, and the spill plan (the on-chip limit, the stack depths a limit certainly spills, the
  scratch range) with the statuses of bus errors on spill writes (WRITE_BUS) and reads
  (DATA_BUS); an error on a depth that may or may not spill is accepted, not required. The
  CHAIN and TREE tests require FEATURE bit 5 or 6. The decode rules are read twice (the
  queue manager's checks and a rule list with reasons) and the two readings are compared on
  random descriptor mutations (``test_cts_decode_two_readings_agree``). Its unit tests are
  ``dv/model/test_hce_tlm.py`` and ``dv/model/test_hce_hash_model.py`` (pytest).
* ``hce_driver`` and CHAIN/TREE: a TREE job's spill bursts are legal only inside its scratch
  range, as aligned 64-byte writes with ID class 2, and its completion record only after every
  spill BRESP.
* ``hce_scoreboard``: matches each popped record to its prediction, checks the destination
  bytes (exact output for OK, untouched for a job that must write nothing, guard bytes around
  every destination), recomputes every OK digest with hashlib or pycryptodome (a session's
  output over all bytes of the session, a squeeze part's as a slice of the one-shot XOF
  stream), and a sample of two per algorithm with the OpenSSL command line
  (``openssl dgst -<alg>``, ``-xoflen`` for SHAKE) at the end of every test; a missing
  ``openssl`` fails the test.
* Keys and MACs (``hce_mac_base_test`` and the ``test_hmac``, ``test_kmac``,
  ``test_mac_sessions``, ``test_key_*`` and ``test_hmac_latency`` tests): ``hce_sideband_agent``
  drives the sideband key port as the SoC key manager would (keys of 1..64 bytes, the port's
  range; an empty key goes over the CSRs; valid held with a stable payload until
  ``key_ready_o``, operations back to back, random filler in the key bytes at and above the
  length and on the idle port; an operation not taken within 20,000 cycles fails the test, with
  valid kept high as the protocol requires); ``hce_key_csr`` loads over KEY_DATA and KEY_CTRL
  (random filler above the length), zeroizes over KEY_ZEROIZE and reads KEY_STATUS,
  KEY_PENDING and the KEY_DATA read-back. The model's key store (``HceKeyStore`` in
  ``hce_tlm``) keeps per slot valid, key, policy, the 8-bit generation, pending operations and
  holders and an injected SECDED flip, and predicts every HMAC and KMAC job, one-shot and
  session parts (ACQUIRE statuses in the specification's order, restore checks with the key
  slot and generation, FETCH counts for the key-store ECC counters); a load or zeroize updates
  it once KEY_STATUS and KEY_PENDING show it landed. The scoreboard recomputes every HMAC with
  cryptography and every KMAC with pycryptodome (``hce_mac_ref``), and a sample of two per
  operation and algorithm with ``openssl mac``. The MAC tests require FEATURE bits 3, 4 and 8
  (HMAC, KMAC, key store) and predict the MAC jobs whatever the bits say, so that on a build
  without them each job's status is reported. The model's unit tests are
  ``dv/model/test_hce_mac_model.py``.
* ``hce_watchdog``: fails the test on an aclk-cycle budget and on a hang (no completion for a
  set number of cycles while jobs are outstanding).
* ``hce_lane_monitor`` (in ``test_pair_*``, ``test_parity_retry``, ``test_reliability_matrix``,
  ``test_tree_stack_ecc``, ``test_chain_perf``, ``test_tree_perf``):
  a passive eclk monitor on read-only engine probes that ``hce_top_public.vlt`` names (the job
  FIFO head and its handshake, the core-job offers ``disp_cl_job_valid``/``cl_disp_job_ready``/
  ``disp_cl_job``, each cluster's ``lane_busy_o``, the output FIFO input, and each cluster's
  core-command channel ``ctrl_core_cmd_*``). It keeps its own model of the dispatcher's window
  from the specification (arrival order, SQ order per queue, context order, ST_RETRY back to
  WAIT) and of the lanes as the selection sees them (assigned from the job's offer until its
  entry ends, one cycle after its STATUS word passes the output arbiter, so free two cycles
  after that word; occupied while ``lane_busy_o`` is high; an ended entry holds its context and
  a retried one waits again once its entry has ended), and checks every offer against the
  placement rule of the unit interfaces: the target lane is free; a SHA-224/256 job (SHA-224
  or SHA-256, any operation but KMAC, TREE only below 8 leaves) takes the free lane beside a
  running SHA-224/256 job when one exists, otherwise lane 0 of an idle core; every other job
  takes lane 0 of a core with both lanes idle; no older eligible job with a legal target waits.
  An offer is legal if it is legal against one of the last four cycle states (the selection
  decides one cycle before the offer appears, from flops that lag the probes). Every cycle,
  an eligible job with a legal target (a freed lane beside a running partner included) may
  wait at most 16 eclk cycles while no offer is pending. It models the
  pair hold of the dispatcher page (pair targets withheld from the eighth pair placement while a
  job of the other class waits with its order satisfied and no core idle, until a core is idle
  or no such job waits), lets CHAIN and TREE jobs on one context slot run together (they only
  read it), lets a job on a context take lane 1 of an idle core (its resident
  core-lane), and ends a retried job of an aborted queue ABORTED. It counts every
  CORE_BLOCK command (lane mask 11: two SHA-224/256 blocks paired; one lane of a SHA-224/256
  job: one unpaired block) for the pairing rate, the share of SHA-224/256 blocks run with both
  lanes busy, printed as INFO in the perf file, and keeps the block timeline per core for
  ``test_pair_perf``. One mutation of the selection was run once by hand against it: window
  entries outside the SHA-224/256 class made ineligible while a pair target exists (so that a
  younger job passes them through the bypass); ``test_pair_mix`` and ``test_mac_sessions``
  (``datacenter_rot``) fail at the monitor's oldest-first and 16-cycle checks, and
  ``hce_disp_chk`` does not fire.
* ``hce_lane_base_test``: the base test with the monitor on, and the register steps shared by
  the reliability tests: RAS counters against ``HceRasModel`` (``dv/model``), injection with the
  check that ``INJECT.arm`` clears (the flip was written; an injection that never fires fails),
  the error-log drain against the error completions (status, queue, SQ index, tag, RAM id,
  detail), the error interrupt (raw, status with the mask on and off, ``irq_err_o``, RW1C
  clear), HALT and restart.
* After every reset (at the start of each test and in the reset test) every register whose
  value the register map fixes is read back and compared with its reset value.

Running
-------

``make -C dv/top`` runs the default set on Datacenter-RoT, ``make -C dv/top CFG=secure_boot``
on Secure-boot, ``TESTCASE=<test module>`` one test, ``make -C dv/top perf`` only the
measurements (``PERF_TESTS``: ``test_latency``, ``test_read_util``, ``test_pair_perf``,
``test_pair_mix`` for the pairing rate, ``test_cq_rate``, ``test_ctx_residency``,
``test_chain_perf``, ``test_tree_perf``, ``test_hmac_latency``, ``test_sample_perf``);
``-j2`` runs
tests in parallel. Results are one JUnit file per test
(``results_<cfg>_<test>.xml`` in the build folder); a test whose simulator leaves no results
gets a failing one. Measured figures are printed in the test log and in the summary, and
written to ``perf_<cfg>_<test>.txt``.

Known failures. ``dv/known_failures.txt`` lists the tests that fail on the current RTL, one line
each: ``suite::test  match=REGEX  reason``, the fields separated by two or more spaces. The test
summary of ``make test`` and ``make ci`` (``dv/tools/summarize.py``) counts a failure of a
listed test as known, so that it does not fail the run, only when REGEX (Python ``re.search``)
matches the failure's message and text in the JUnit file; for a top-level test the message is
the error count and the first error (``N errors; first: ...``), or the watchdog's reason, so an
entry's pattern names its count where the count is fixed. Any other failure of a listed test
fails the run and the summary names the entry that did not match; an entry that cannot be
parsed fails the run. A listed test that passes counts as passed (``PASS*``).

The default set is the same list of tests on both configurations, sized so that each
configuration finishes in about 8 minutes including the Verilator build. Secure-boot runs
shorter stimulus where a test scales with the configuration: boundary lengths for k = 0 and 1
blocks (k = 0, 1, 2 at Datacenter-RoT) and fewer random jobs.

Keyed MACs and the key store. ``make -C dv/top mac`` runs ``MAC_TESTS`` (``test_hmac``,
``test_kmac``, ``test_mac_sessions``, ``test_key_status``, ``test_key_zeroize_race``,
``test_key_load_mix``, ``test_hmac_latency``, ``test_key_hygiene``); all eight are in the
default set (on both
configurations in ``make ci``) since the cluster's key use and MAC passes were merged and
FEATURE bits 3 and 4 set, and none is listed in ``dv/known_failures.txt``. What was run: before
the key store was built every one of them failed as the specification predicts for such a build
(HMAC and KMAC jobs UNSUPPORTED, KEY_STATUS and KEY_PENDING answering SLVERR, the sideband port
never ready); with the key store and the key-load path built but not yet used by the clusters
the key loads over both paths landed and read back as specified while HMAC and KMAC jobs still
ended UNSUPPORTED; with the cluster's key use and MAC passes (the integrated build) all seven
pass on both configurations in ``make ci``, and a key store whose holders are never killed fails
``test_key_status`` and
``test_key_zeroize_race``. A load path that does not clear the slot's bytes at and above the key
length passes every MAC test: the key beats and the padding unit use only the key's length, so
no top-level result shows those bytes (only a bench at the key store's ports can).
``test_hmac_latency`` measures 547 aclk (Datacenter-RoT) and 554 (Secure-boot) for the 64-byte
HMAC-SHA-256 job in ``make ci`` on the integrated build; it has no target (INFO).

Measurements. ``test_latency``, ``test_read_util`` and ``test_pair_perf`` print the figure, its
target and PASS or MISS; the pairing rate of ``test_pair_mix`` is INFO. The targets are
specified at Datacenter-RoT: there a MISS fails the test, and the lead lists it as a known
issue. On Secure-boot the figure is printed with the Datacenter-RoT target
and INFO and does not decide the test. Both tests check the memory latency they rely on (20 and
100 cycles) on the port.

Acceptance test of use case 1
-----------------------------

The requirements' first acceptance test runs in CI as ``test_bulk_all_queues``, in the default
set of ``dv/top`` and therefore on Datacenter-RoT (8 queues, suite ``top-datacenter_rot``) and
on Secure-boot (2 queues, suite ``top-secure_boot``). ``make ci`` runs it once per configuration,
in the coverage build (the same test, seed and assertions as ``make test``; see Sign-off), and
takes its verdict and its coverage from that run. Clause by clause:

* *Random messages of 0 to 8 KiB on all queues at once*: every queue is set up (random ring
  sizes of 4 to 32 SQ and 4 to 16 CQ entries, weights 0 to 8, interrupt and polling queues, a
  delayed CQ-head write) before the sequence submits; ``HceSeqBulk`` deals every mode's
  boundary lengths round robin over all queues and adds 3 (Secure-boot 2) random lengths of 0
  to 8,192 bytes per queue in random modes; the driver keeps every queue's requests going at
  once. The test fails unless every (queue, mode) pair completed at least one OK digest.
* *Every length within 9 bytes of a block or rate boundary, each mode meeting each of the 19
  offsets around at least one boundary*: for every one of the fourteen modes (the twelve
  fixed-output modes, SHAKE128/256, cSHAKE128/256) every length k*B + d with d = -9..+9 at k = 1
  and k = 2 (Secure-boot k = 1) and d = 0..9 at k = 0, where B is the mode's block or rate size;
  every d at one random far k up to 8 KiB for one mode of each block or rate size (Secure-boot:
  SHA-256); for SHA-2 the lengths around the length-field spill point. So each mode meets all
  19 offsets around the k = 1 boundary on both configurations. Every boundary of every mode up
  to 8 KiB is run only by ``make -C dv/unit/cluster sweep`` (outside CI, see below).
* *Under AXI backpressure and random memory latency*: random latency per burst (reads 4 to 80,
  writes 4 to 60 aclk), backpressure on all five channels in alternating heavy (AR, AW, B 20 %;
  R, W 25 % of cycles paused) and light (5 %) phases of 8,000 aclk, read responses reordered
  across IDs and read data interleaved.
* *Every digest against the model and against hashlib or OpenSSL*: the scoreboard matches every
  completion to the transaction-level model's prediction and recomputes every OK digest with
  hashlib or pycryptodome; a sample of two per mode goes through ``openssl dgst`` at the end of
  the test (a missing ``openssl`` fails it).

Every clause is met on both configurations by the test as it stands; the test was not changed.
What it did not show by itself is the offset clause as a measured fact: the cover point
``UC1_BOUNDARY_LENGTHS`` is a covergroup with one coverpoint per mode (14) and one bin per offset
d = -9..+9 around a boundary k * B with k >= 1 (bin ``d[i]`` is the offset i - 9), sampled on
every HASH job that enters the dispatcher window, so ``make coverage`` (and ``make ci``) fails
when any of the 266 (mode, offset) pairs is not run. The bins are merged over both
configurations; that each configuration meets every pair on its own follows from the sequence
(k = 1 on both), not from the report.
``test_smoke``, ``test_unaligned`` (every buffer offset, page crossing) and ``test_sessions``
cover the same digests with other buffer layouts and multi-part jobs.

Inline stream unit (INLINE_EN)
------------------------------

The AXI4-Stream inline path (:doc:`units/inline`) is a build option that is off in both shipped
configurations; only its unit is built. Its bench, ``dv/unit/inline`` (``make
test-inline.dc``: 128-bit, 32 KiB buffer, 16 packets, 8 streams; ``make test-inline.small``:
128-bit, 4 KiB, 4 packets, 2 streams; ``make test-inline.w64``: 64-bit, 4 KiB, 8 packets, 2
streams), drives both stream ports and stands in for the engine: it
takes the job offers after random delays, issues the read commands on free streams, reads them
with random back-pressure, hashes what it read with hashlib and returns the digest words in
bursts of up to 16 (bursts of different jobs interleaved) and the STATUS word. The scoreboard
forms each packet's expected output from the specification and the packet as sent: every data
beat as it came (TDATA, TKEEP, TID), the digest beats and their TKEEP, TLAST, the TUSER status
and poison, one error-log record per non-OK packet; the engine stand-in checks that each job
read exactly the packet's kept bytes, with its exact length when the job was not open.
``hce_axis_chk`` is bound on both stream ports, ``hce_hs_chk`` on the job offer, and
``hce_inline_chk`` checks the buffer accounting and the FIFOs inside and holds the unit's cover
properties (APPEND digest beat, RECORD packet, too-long, a beat waiting for a free word, an open
job; null and partial TKEEP beats and stalls on both ports in ``hce_axis_chk``). These cover
properties are not in the cover-point table below.

=======================  ==========================================================================
Test                     What it checks
=======================  ==========================================================================
test_inline_random       80 (small: 40) packets of 0 to 8 KiB on all 16 TIDs: APPEND and RECORD,
                         SHA-2, SHA-3 and SHAKE at several output lengths, a disabled and an
                         unknown profile, a profile maximum; random null bytes and null beats,
                         back-pressure on s_axis, m_axis and the read streams
test_inline_too_long     packets at, one over and far over the maximum in both modes; APPEND
                         packets that fit the buffer with their digest slot exactly, one word over,
                         and twice the buffer; a RECORD packet three buffers long (hashed)
test_inline_ecc          single-bit injection (corrected, counted, packet intact), double-bit
                         injection in APPEND and RECORD packets (poisoned beat, DATA_ECC, no digest,
                         one record), scrubbing on beside traffic
test_inline_flush        flush with packets held, one leaving and one partly received, then traffic
test_inline_abort        engine-only reset with jobs in flight, packets during the reset, traffic
test_inline_ereset_held  packets whose first beat waits inside the unit (packet table full) or
                         is held on the port across an engine-only reset (engine stand-in
                         answering, then held) or a profile disabled and enabled with another
                         algorithm, and a reset request one cycle after a first beat's take:
                         each packet hashed per the profile of its take (hashlib) or ABORTED,
                         no beat taken while INL_CTRL.enable is 0
test_inline_profile      key errors from the engine, a profile disabled with packets in flight, a
                         halted bound queue
test_inline_perf         unit figures (INFO) with an engine stand-in answering at once
test_inline_pkt_count    the packet count (INL_STATUS [15:8]) read with m_axis_tready low, after
                         packets in and after whole packets out, one SHA-256 APPEND profile, far
                         past 2 * INLINE_PKTS packets (several wraps of the table's pointers):
                         packets received less packets out, one less only where the oldest packet
                         not out may have retired (its STATUS word in, its beats read out); every
                         packet checked by the scoreboard; 0 at the end
=======================  ==========================================================================

At the top level (``dv/top``, configuration ``datacenter_rot_inline``, suite
``make test-top-datacenter_rot_inline``: the tests below with ``test_smoke``,
``test_bulk_all_queues``, ``test_csr_periphery`` and ``test_ras_paths``), the stream agent
``hce_axis_agent`` (cocotbext-axi AxiStreamSource on s_axis, AxiStreamSink on m_axis, random
pauses on both) sends packets built by ``hce_inl_packet`` (random null bytes and all-null
beats) and ``hce_inline_base_test`` compares every output beat with the specification's
output; digests come from hashlib. ``hce_axis_chk`` runs on both top-level streams through the
bind on ``hce_inline``.

=========================  =========================================================================
Test                       What it checks
=========================  =========================================================================
test_inline_regs           profile words (undefined bits, weight and slot count 0 read 1), writes to
                           an enabled profile ignored but clearing enable, read-only and unmapped
                           offsets SLVERR, INL_CTRL.enable gating s_axis_tready, the counters
test_inline_errors         disabled and unknown TIDs (four kinds) byte for byte with STREAM_TID, one
                           packet longer than the buffer, error-log records and ERR_CAUSE bit 7;
                           single- and double-bit packet-buffer injection; flush with the output
                           held
test_inline_random         the acceptance test: random packets of 0 to 8 KiB on random TIDs in both
                           modes and several algorithms against hashlib, RECORD digest-ring slots,
                           too-long packets (profile maximum and longer than the buffer). Fails
                           until RECORD output is built (known failure)
test_inline_append         random APPEND HASH packets of 0 to 8 KiB, too-long packets, TID errors
test_inline_latency        64-byte SHA-256 APPEND on an idle engine, TLAST in to last digest beat
                           out (INFO)
test_inline_perf           4 KiB SHA-256 APPEND back to back, eclk per two blocks per core as
                           ``test_pair_perf`` measures (target 72; known failure, README)
test_inline_mixed          memory jobs on every queue beside APPEND packets, both checked
test_inline_ereset         engine-only reset with 2 to 5 packets held, m_axis_tready low: the egress
                           offer stays until taken, every held packet leaves in order with its
                           digest (hashlib) or ST_ABORTED without digest beats if its job had been
                           taken; offered and not yet offered cases; stream checkers on
test_inline_ereset_held    engine-only reset with the 16-entry packet table full, a 17th packet
                           whole in the input skid buffer and the 18th packet's first beat held back
                           on s_axis, m_axis_tready low until after the reset: packets 0 to 15 and
                           the 17th leave with their digests (hashlib), the held beat is not taken
                           while INL_CTRL.enable is 0 after the reset, later packets hashed after
                           the re-enable (ABORTED accepted only for a first beat taken in the cut
                           window); error-log records, TVALID rules on both streams
test_inline_enable_toggle  24 packets of 50 to 1,500 bytes back to back with INL_CTRL.enable written
                           0 and 1 every 1 to 12 aclk: no assertion fires, every packet leaves whole
                           with the right digest
test_inline_status_count   INL_STATUS with m_axis_tready low: 1 to 8 SHA-256 APPEND packets of 17 to
                           200 bytes in per round, a random number of whole packets out, at least
                           ten rounds and 72 packets (past the wraps of the table pointers at 32
                           and 64): [15:8] the packets not yet out, less only those that INL_FREE
                           shows wholly issued by the egress (retire rule), idle exactly at 0,
                           flush busy 0; every packet with its digest (hashlib); fails as "case not
                           exercised" without a read with the pointers wrapped apart
=========================  =========================================================================

Not written yet: key-error, HMAC/KMAC and halted-queue tests at the top level, the CQ-record
check of RECORD packets, and the WRR share of mixed traffic.

Sign-off: coverage, formal, mutants
-----------------------------------

``make ci`` runs lint, test, elab, coverage, formal and mutants as one parallel make run
(``JOBS`` jobs, the longest suites first), then prints each target's verdict and wall-clock time;
it fails when any of the six fails. In ``make ci`` every test suite runs once, in the coverage
build, and gives both results: **CI's test verdict comes from the instrumented build** (the same
tests, seeds and random initial state as ``make test``, assertions on, Verilator
``--coverage-line --coverage-user`` added; ``dv/tools/summarize.py`` over ``build/cov``), and the
same run's coverage files give the coverage figure. ``make test`` is unchanged (the plain build,
for developers); it is not run in CI. Running every suite twice (plain, then instrumented) would
add the whole plain test time to CI for the same verdicts.

Coverage (``make coverage``). Every unit and top-level suite (``UNIT_TESTS`` and ``TOP_TESTS`` of
the Makefile, so a suite added there is in it; both shipped configurations and the
configuration options that have suites) is built with ``HCE_COVERAGE=1``: one coverage file
per unit suite, one per test at the top level. ``dv/tools/cov_report.py`` checks that every
suite left coverage data and that every top-level test with a result left its file (a suite or
test without data fails the report: a partly measured run never passes), merges them with
``verilator_coverage`` and counts, over every ``.sv`` file of ``rtl/``, the source lines of every
line-coverage block (a line is hit when a block covering it ran) and the branches (every
``if``/``else``/``elsif`` arm, ``case`` item and ``?:`` arm). It writes a table per ``rtl/``
folder and the totals to ``build/cov/report.txt`` and the missed lines and branches of every file
to ``build/cov/missed.txt``, and fails below 90 % of lines or of branches. A file of ``rtl/``
with no coverage point at all (its module is built by no suite, for instance behind an option no
suite turns on, or it holds only declarations) is listed as ``NOT BUILT`` and fails the report
unless ``dv/tools/cov_exclude.txt`` excludes it whole with a reason. A file without procedural
code (instances and continuous assignments only: Verilator gives such a file no line or branch
point even where it is built; 11 files, among them most of ``rtl/top``) is listed as
``STRUCTURAL`` and does not fail; whether a suite builds it can not be told from the data.
Code inside a file that a build does not elaborate (a generate branch of an option) has no
coverage point and is not counted; the report can not list it. Exclusions (``dv/tools/cov_exclude.txt``: file and lines,
or a whole file, each with its reason) are only for code that no shipped configuration can
reach or for checker-only code, never for code that the tests miss; an excluded line that a
test hit fails the report (the code is reachable). Verilator 5.052 does not count an
``if``/``else`` or ``case`` arm whose statement is a ``return`` (in a function: its counter is
placed after the jump, so it reads 0 however often the arm runs; checked on a small example):
the report leaves such an arm without a hit out of the totals and lists every one by file and
line under ``NOT MEASURED``, so that they are named, not hidden (in the 19 suites that ran
for this revision: 61 arms, 57 lines, the table functions of ``hce_pkg``, ``hce_sampler``,
``hce_core_ctrl``, ``hce_cplw`` and ``hce_ras``). Rewriting those functions with an assignment per arm and one return would
make them measurable. A known shortfall is listed in
``dv/known_coverage_gaps.txt`` with its reason (a figure the measurement may not fall below,
or a cover point); the target then passes at that figure or above and fails below it, as
``dv/known_failures.txt`` does for tests. A test that fails in the coverage build fails the
target as in ``make test``.

Every cover point of the table below is a cover property, a set of cover properties named
``<point>__<part>``, or a covergroup coverpoint named ``<point>__<part>`` whose bins are parts
(the point's count is that of its least-hit part), in the bound checkers
``dv/assert/hce_cov_job_chk.sv`` (job window of the dispatcher: operations, modes, flags,
lengths and the boundary covergroup, addresses, CHAIN, TREE and SAMPLE parameters, the STATUS
word of each job, lane pairs, session parts on both lanes of a core, SAMPLE beside HASH),
``hce_cov_cpl_chk.sv`` (completion writer: status of each completion, ring phase, order,
records in flight, failed record writes, error-log records), ``hce_cov_ras_chk.sv``
(corrected events per RAM, midstate parity events, scrub reports), ``hce_cov_eng_chk.sv``
(core-job channel), ``hce_cov_wrr_chk.sv`` (the queue manager's weighted arbiter: a round that
ends with every requesting queue granted exactly its weight, two weights differing),
``hce_cov_cq_chk.sv`` (a queue with its head descriptor buffered and no CQ room, and the CQ_HEAD
write that frees it), ``hce_cov_dec_chk.sv`` (decoded SAMPLE descriptors, valid and
DESC_INVALID), ``hce_cov_port_chk.sv`` (the ports of ``hce_top``: AXI stalls, ID classes,
error responses, bursts, register writes and reads by address and value, the key port,
interrupts, each reset asserted with bus transactions outstanding), all bound by
``hce_cov_bind.sv`` in the top-level builds; and in the unit checkers that the unit benches
compile as well: ``hce_key_chk.sv`` (key store: ACQUIRE answers, FETCH beats, releases, kills,
operations waiting for holders and writes beside them, scrub write-backs, loads of a pending
slot, zeroizes of a held slot), ``hce_ctx_chk.sv`` (a save and a restore read before the sweep
after reset has ended), ``hce_sampler_chk.sv`` (a covergroup of the kept candidates per word,
one coverpoint per group size with a bin per count; output stalls and input gaps; the
standards' and edge parameter sets as the sampler takes a job, the same parts as at the job
window, a part counting where it is hit) and
``hce_cov_regs_chk.sv`` (bound by ``hce_cov_regs_bind.sv``: RAS_DROPPED and JOBS_ABORTED events
of the engine registers; compiled by ``dv/unit/eng_regs`` and the top level). A cover property
observes the hardware event the point needs; that the test also checks the result is the test's
part (the point's status column). The report lists every point with its count and, for a point
without a hit, its parts without a hit; a point without a cover property or without a hit fails
the target unless ``dv/known_coverage_gaps.txt`` names it with a reason.

Formal (``make formal``, ``dv/formal/run.sh``). SymbiYosys with yices; a proof passes only on
``DONE (PASS``; an undecided (k-induction step failed), failed or timed-out proof fails the
target. Every proof below is an unbounded proof by k-induction with the depth given (basecase
and induction step both to that depth); the cover run reaches every cover statement within
its depth. Each property is also a concurrent SVA property of the bound checker named, which
runs in Verilator in every top-level test (and in the unit benches that compile it).

.. list-table::
   :header-rows: 1
   :widths: 22 48 12 18

   * - Proof (dv/formal)
     - Properties, configuration
     - Method
     - Checker in simulation
   * - hce_rr_arb
     - grant zero or one-hot, only to requesters, work conserving, index matches, wait of a
       requester at most N - 1 grants to others (N = 4)
     - k-induction, depth 8
     - hce_onehot_chk, hce_arb_chk
   * - hce_wrr_arb
     - as hce_rr_arb, wait at most (N - 1) (2^WEIGHT_W - 1) grants
     - k-induction, depth 10
     - hce_onehot_chk, hce_arb_chk
   * - hce_qm_arb
     - the queue manager's weighted arbiter: one-hot, work conserving, a queue with credit
       before any without, credit flags against the credits
     - k-induction, depth 8
     - hce_onehot_chk, hce_arb_chk
   * - hce_key_load_arb
     - the key-load arbiter: work conserving, held offers, one source per transfer, dropped
       sideband offers of missing slots, payload of the granted source, wait of one transfer
     - k-induction, depth 6
     - hce_key_load_arb_chk
   * - hce_sync_fifo
     - occupancy 0..DEPTH, count against a model, exact full and empty, held output, one word
       followed from push to pop (order and integrity), DEPTH 3
     - k-induction, depth 10
     - hce_fifo_chk, hce_hs_chk
   * - hce_credit_cnt
     - count within 0..MAX against a model, avail exact
     - k-induction, depth 4
     - hce_credit_chk
   * - hce_scrub_ctl
     - write-backs write exactly the word the RAM holds, initialization order, no read during
       it, write-back queue never overflows (4-word RAM model)
     - k-induction, depth 16
     - hce_scrub_chk
   * - hce_async_fifo
     - both clocks free (any ratio and phase, no one-clock abstraction), DEPTH 4: each Gray
       pointer is the code of its binary pointer and moves by at most one bit per edge of its
       clock; occupancy 0..DEPTH; not full only below DEPTH words; valid only with a word; the
       synchronizer stages hold pointer values between the far pointer and the local one
     - k-induction, depth 6; cover run (depth 24) reaches full after a pointer wrap and empty
       after one
     - hce_async_fifo_chk (every instance: the crossings of hce_cdc; dv/unit/async_fifo)
   * - hce_disp_order
     - the dispatcher's job window with 1 core, 2 queues and a window of 4, commands, STATUS
       words and issue decisions free within the selection's rules: the arrival matrix is a
       strict total order of the valid entries, an entering job is the youngest, the queue and
       context matrices equal the arrival order restricted to the same queue and to a context
       conflict, and an entry may start exactly when it waits with no older waiting entry of
       its queue and no older conflicting entry in the window
     - k-induction, depth 4
     - hce_disp_win_chk (top level, both configurations; dv/unit/disp)
   * - hce_cplw_tail
     - the completion writer with 2 queues at 128-bit data and 8-entry rings, BRESPs only for
       records in flight: the CQ tail moves only on an OKAY BRESP of the open queue, by one
       entry in ring order, or to 0 at the restart; the entries from tail to issue pointer are
       the records in flight; a followed record's OKAY BRESP comes with every earlier record of
       its queue released and moves the tail from that record's entry
     - k-induction, depth 12
     - hce_cplw_chk (top level; dv/unit/wdma)
   * - hce_keccak_chi_masked
     - one masked chi row (5 bits, two shares, its DOM register), shares and randomness free in
       every cycle: after a load, the XOR of the output shares equals chi of the XOR of the
       input shares for every value of the randomness, and holds while the register holds
     - k-induction, depth 3
     - hce_keccak_chi_masked_chk (every row of the masked core in dv/unit/core MASKED=1)

Masked Keccak (MASKED_KECCAK = 1, :doc:`units/masking`). The core bench with the option
(``make -C dv/unit/core MASKED=1``: suite ``core.masked``) runs the core's default set on the
masked build (unmasked jobs) plus ``test_core_masked`` (every Keccak-family mode as masked
jobs against the model and hashlib or pycryptodome, random lengths to 8 KiB, KMAC with keys of 1
to 64 bytes, reseeds inside jobs, a repeated seed word, entropy starvation) and
``test_core_masked_perf`` (``make -C dv/unit/core perf-masked``). The fixed-versus-random
leakage test ``test_core_leak`` (``make -C dv/unit/core leak``, 2,000 runs, outside CI for its
run time) and its two deliberate test bugs (``make -C dv/unit/core leak-mutants``, table
``dv/unit/core/leak_mutants.tsv``, each applied to a copy of the tree) are described in
:doc:`units/masking`. The top-level subset ``top-datacenter_rot_masked`` runs the Keccak paths'
tests on the configuration with the option and the masked top-level tests:

* ``test_masked``: every Keccak-family mode masked beside its unmasked twin through the entropy
  port, reseeds inside jobs, a repeated seed word, entropy starvation and ENTROPY_TIMEOUT,
  MASKED_ONLY, a zeroize of a masked KMAC job waiting for entropy, the flag's DESC_INVALID
  cases.
* ``test_masked_keys``: keys of 1 to 64 bytes in every slot over the sideband port as two random
  shares (``key_data_i`` xor ``key_data1_i``) and over the CSRs; masked KMAC128, KMAC256 and
  KMACXOF with messages of 0 to 8 KiB against the model, pycryptodome and their unmasked twins'
  bytes; MASKED_ONLY (unmasked KMAC and HMAC refused KEY_POLICY, masked KMAC runs, the table's
  bit still needed); a zeroize ten blocks into a masked KMAC (KEY_ZEROIZED) and at random
  points of ten masked KMAC jobs over both ports (the right MAC, or KEY_ZEROIZED or KEY_EMPTY
  with no output); RAM_KEY injection without and with INJECT bit 7 SHARE1 (single corrected and
  counted, double KEY_ECC, slot invalid, record); RAM_SHARE_BANK with SHARE1 into the core of a
  running masked job (single: one retry, CORR_CNT[8] corrected; double: STATE_PARITY, CORR_CNT[8]
  uncorrectable, a record naming RAM id 8) with an unmasked job beside it.
* ``test_masked_sessions``: sixteen masked hash sessions over every Keccak algorithm with SQUEEZE
  parts, spread and on one queue, beside unmasked ones; masked KMAC and KMACXOF sessions; a masked
  and an unmasked descriptor on one context slot refusing each other (CTX_INVALID, detail the
  slot, nothing saved, the session going on with a part of the right mark) for HASH, SHAKE
  squeeze states, KMAC and KMACXOF. Masked sessions are not built: a known failure until they
  are.

The entropy port's ENT_W = 32 word pairing in ``hce_cdc``, which no shipped configuration
builds, has the unit suite ``cdc_ent`` (``make test-cdc_ent``, ``dv/unit/cdc_ent``):
``hce_cdc`` with ENT_W = 32, MASKED_KECCAK = 1, one core and 64-bit AXI, every checker and bind
file compiled in; pairing order (the first word in bits 31:0) at four clock ratios,
back-pressure (16 to 17 words taken against a stalled reader, then every word out in order),
reset with half a pair and a filled FIFO (nothing from before the reset comes out, pairing
restarts at bits 31:0), and the entropy error pulses crossing one for one.

Mutants (``make mutants``). Thirty one-line faults, deliberate test bugs applied one at a time to
a copy of ``rtl/`` and ``dv/`` (never to the tree itself; the product carries no switch for
them), are kept in ``dv/mutants/mutants.tsv``: draw number, file, line where drawn, control or
data, old text, new text, the test that catches the fault and its configuration. The lines
were drawn once: ``dv/mutants/candidates.sh`` lists every statement of the unit folders of
``rtl/`` that assigns a value or tests a condition (5,451 lines; package, configuration and
technology folders left out), ``shuf`` with a random source from the seed 20261219 orders
them (the command is in the table's header), and the first 15 control and the first 15 data
lines in drawn order were taken (control: state, handshakes, counters, credits, pointers,
arbitration, enables, error and status flags; data: data words, addresses, lengths, constants
and field values). Two drawn lines were redrawn because their text occurs twice in their file,
so the runner could not find them by their old text. ``dv/mutants/run.py`` copies the tree,
finds the old text (it must occur exactly once in the file, wherever the line has moved since
the draw) and replaces it, and runs the row's test in the smallest shipped configuration that
has the line (the unit bench's Secure-boot parameters, 64-bit data for the cluster). A kill is
a failing check of the test, its cycle watchdog or a bound checker's assertion; a build error
or a wall-clock time-out is no kill and fails the target. A row marked equivalent passes only
when its eqy proof (``dv/mutants/eqy/<draw>.eqy``, original against mutant) reports the designs
equivalent. The mutant's model is compiled without C++ optimization (the tests are short and
the builds long). ``make mutants`` fails unless every row is killed, proved equivalent or
waived, and on more than two waived rows; one row is waived (34, with its reason in the table).

Full boundary sweep (``make -C dv/unit/cluster sweep``, outside CI because of its run time):
every length within 9 bytes of every block or rate boundary up to 8 KiB in every mode, at the
core cluster's ports against hashlib and the model.

What was run for this revision (a shared machine: other builds and a layout ran at the same
time, so the times below are upper bounds, each with at most three jobs of these runs at once):

* ``make formal``: all eleven runs pass (ten proofs by k-induction, one cover run), 80 s in all.
* ``make mutants``: every row run (the runner, one row at a time): 27 killed, 2 proved
  equivalent by eqy (11 and 23), 1 waived (34: with the fault a needless flush cycle follows a
  job's last word that ends exactly at a beat boundary, so a burst closes one cycle later or the
  next word waits one cycle, with the same bus traffic; eqy compares cycle by cycle and does not
  apply). Survivors on the first run and what closed them: 10 (a residency record of a slot whose invalidation report
  lags its cleared valid bit) by the new ``test_disp_res_lag``; 47 (the carry of the byte count
  past 2^64) by the new ``test_pad_count_carry``; 11 (a reset value never observed) and 23 (a
  default overwritten in every field) by eqy; 19, 20, 32 and 48 by the test that reaches the
  line (one-leaf TREE, KMAC's right_encode(L), the rebase base, the padding unit's pair
  writes), named in the table. A kill's check is a scoreboard or bench check, a cycle
  watchdog or a bound checker's assertion (the log of each row is in ``build/mutants``).
* The new checkers ``hce_async_fifo_chk``, ``hce_disp_win_chk`` and ``hce_cplw_chk`` pass in
  their unit benches (``dv/unit/async_fifo``; ``dv/unit/disp`` at both configurations;
  ``dv/unit/wdma`` at its small configuration) and are lint-clean with every top-level
  checker on both configurations.
* ``make coverage`` (in ``make ci``, every suite once in the coverage build, through ``bash
  .ci/run`` on the merged RTL, on a shared machine, 87 minutes for all of ``make ci``): 99.3 %
  of the lines (7,776 of 7,832) and 99.0 % of the branches (3,784 of 3,824) of ``rtl/``, 121 of
  155 files with coverage points (the others declarations, structure only, or excluded with a
  reason in ``dv/tools/cov_exclude.txt``), 61 return arms not measured. The top-level coverage
  builds split the coverage-point registration (``--output-split-cfuncs 1000``): without it one
  generated function of 8,100 (Secure-boot) to over 20,000 (Datacenter-RoT) points took the C++
  compiler tens of minutes. Cover points without a hit, listed with their reasons in
  ``dv/known_coverage_gaps.txt``: ``UC2_TREE_SPILL`` (READ), ``UC2_TREE_SPILL_BUS`` (READ) and
  ``DMA_SPILL_READ_ORDER`` look for the spill ID class on spill reads, which go through the read
  DMA under data-class IDs; ``RST_BUS_DOMAIN_UNDER_TRAFFIC`` and ``RST_BOTH_UNDER_TRAFFIC``
  sample a traffic term that the bus reset clears first; ``SAMPLE_ERRORS`` (WRITE_BUS) has no
  test. The run found a fault of the report (a unit suite's one coverage file taken for missing
  per-test data) and a stale exclusion (the clock gate, now in every build); both were fixed and
  the report rerun on the same data.
* ``make -C dv/unit/cluster sweep``: run on commit 5559a39 (main's cluster RTL), 128-bit data,
  split over processes by mode (``HCE_SWEEP_ALGS``) on a machine shared with CI, the layout run
  and the gate-level build, 2 h 47 min: 14 of 14 modes, 25,895 lengths, 0 errors (SHA-384
  reports its result in the test's per-mode line only; its process was stopped after that mode
  to start the other SHA-512 modes apart). The same on commit 92f009f (2 h 35 min); an earlier
  run on commit e442742 stopped after 11 modes (22,673 lengths, 0 errors).

Cover points
------------

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Cover point
     - What is exercised and checked
     - Status
   * - UC1_SMOKE
     - one SHA-256 and one SHA3-256 job on queue 0, end to end
     - implemented test test_smoke
   * - UC1_ALL_MODES
     - all twelve fixed-output modes, SHAKE and cSHAKE, on every queue at once; the test
       checks that every (queue, mode) pair completed at least one OK digest
     - implemented test test_bulk_all_queues
   * - UC1_BOUNDARY_LENGTHS
     - every length within 9 bytes of k blocks (k = 0, 1, 2 for every algorithm, and one far
       k up to 8 KiB for one algorithm of each block or rate size; on Secure-boot k = 0, 1
       and one far k for SHA-256)
     - implemented test test_bulk_all_queues
   * - UC1_SHA2_LENGTH_FIELD_SPILL
     - SHA-2 lengths around the point where the length field spills into an extra block
     - implemented test test_bulk_all_queues
   * - UC1_EMPTY_MESSAGE
     - zero-byte source in every mode
     - implemented test test_bulk_all_queues
   * - UC1_RANDOM_0_8K
     - random message lengths from 0 to 8 KiB
     - implemented test test_bulk_all_queues
   * - UC1_XOF_ANY_LENGTH
     - SHAKE and cSHAKE output of 1 byte, default, below one rate block and over several
       squeeze blocks
     - implemented test test_bulk_all_queues
   * - UC1_TRUNCATION
     - fixed-output modes with out_len below the digest length
     - implemented test test_bulk_all_queues
   * - UC1_CSHAKE_N_S
     - cSHAKE with empty N and S (equals SHAKE), short N and S, and S longer than one rate
       block
     - implemented test test_bulk_all_queues
   * - UC1_AXI_BACKPRESSURE
     - random stalls on AR, R, AW, W and B, random latency, out-of-order responses across IDs,
       interleaved read data
     - implemented test test_bulk_all_queues
   * - UC1_DIGEST_CROSS_CHECK
     - every OK digest against the model and hashlib/pycryptodome; a sample of two per
       algorithm against ``openssl dgst`` (the test fails when ``openssl`` is missing)
     - implemented test test_smoke, test_bulk_all_queues, test_unaligned (every test)
   * - UC1_UNALIGNED_BUFFERS
     - every source and destination byte offset within two data beats, offsets up to 63,
       one-beat and sub-beat buffers
     - implemented test test_unaligned
   * - UC1_PAGE_CROSSING
     - source and destination buffers that cross a 4 KiB page (bursts split)
     - implemented test test_unaligned
   * - Q_RING_WRAP_PHASE
     - SQ and CQ rings of 4 to 32 entries wrapping many times; phase bit flips per pass
     - implemented test test_bulk_all_queues
   * - Q_CQ_FULL_STALL
     - software holds the CQ head back; the queue stalls, no record overruns the ring, other
       queues go on
     - implemented test test_bulk_all_queues
   * - Q_OUT_OF_ORDER_COMPLETION
     - records of one queue in an order other than SQ order, matched by tag and SQ index
     - implemented test test_bulk_all_queues
   * - Q_WRR_WEIGHTS
     - queues with weights 0, 1, 2, 4 and 8 all progress (no starvation)
     - implemented test test_bulk_all_queues
   * - Q_WRR_SHARE
     - launch shares: for queues that stay backlogged with the launch as the bottleneck,
       every round of sum-of-weights launches holds exactly each queue's weight (weight 0
       counts as 1); with the descriptor reads as the bottleneck the arbiter is
       work-conserving (a queue without a head holds no round, its unused credit is dropped),
       so the shares follow the supply and every queue has at least one launch per round
       (weights 1:3:8:15, a set over all queues with 0 and 40, and one with 255); at the top
       level, with weights 0, 2, 5, 8 (Secure-boot 0, 4) and identical backlogged jobs, each
       queue's completion records over 12 (16) whole rounds number its weight per round within
       the tolerance 2 x weight + ceil(DISPATCH_WINDOW x weight / sum of weights) + 2 (one
       round's weight at either end, its part of the jobs in flight, reordering across cores);
       measured exact on both configurations (the earlier 16 % shortfall of the weight-8 queue
       was the CQ room read as full while CQ_HEAD ran ahead of the tail, see the queue
       manager page); launches are not visible at the top-level ports
     - unit test test_qm_wrr_rounds (dv/unit/qm); implemented test test_wrr_share
   * - Q_PREFETCH_BURST
     - descriptor reads stay inside the SQ ring, never cross its end, carry at most four
       descriptors, and fetch only slots that software submitted, announced with a doorbell
       and whose job has not completed (checked on every descriptor read)
     - implemented test test_bulk_all_queues (checked in every test)
   * - Q_DOORBELL_TO_AR
     - an SQ_TAIL write whose AW and W are accepted together puts the new tail on the queue
       manager's configuration port 2 cycles later, with B valid in the same cycle, for every
       queue; the queue manager raises the descriptor AR 1 cycle after the new tail (3 cycles
       from the doorbell handshake to AR, part of the latency budget)
     - unit test test_csr_doorbell (dv/unit/csr), test_qm_prefetch (dv/unit/qm)
   * - Q_PREFETCH_ONE_BURST
     - contiguous descriptors fetched as one burst (efficiency, not checked)
     - planned
   * - Q_FENCE
     - a FENCE job's first source read comes after the completion record of every earlier
       job of its queue
     - implemented test test_fence
   * - Q_ABORT
     - software abort of a busy queue (CMD bit 1) beside random traffic on the other queues:
       before any of its jobs launched, with jobs of mixed lengths running, prefetched and in
       the SQ (launches frozen by the engine enable so that SQ_HEAD names the jobs that left),
       and once without the freeze; every descriptor from SQ_HEAD to the tail ends ABORTED
       (detail 0, no output, CQ interrupt, its tag), a job that had left ends ABORTED (output
       inside its destination allowed) or OK; the queue is halted when done, a descriptor
       submitted after the abort does not run until the restart, then completes; one
       error-log record per ABORTED record
     - implemented test test_queue_abort
   * - Q_DISABLE
     - QREG_CTRL.enable cleared on a busy queue (frozen launches, and once unfrozen): jobs
       that had left complete normally with their records at the CQ tail, the others never
       complete and write nothing; the other queues keep completing meanwhile; with no job
       in flight SQ_HEAD reads 0, CQ_TAIL is kept and HALT is clear; SQ_TAIL and CQ_HEAD set to 0
       and the queue enabled again on the same rings and on fresh rings, new jobs complete
     - implemented test test_queue_disable
   * - Q_REENABLE
     - a queue disabled and enabled again (SQ_TAIL and CQ_HEAD 0) while its descriptor read is
       held 1,500 aclk: plain, after an abort, during a halt's prefetch flush; no descriptor
       read, no destination write and no record until the next doorbell, also after the held
       read returns; HALT clear, SQ_HEAD 0; fresh SHA-256 jobs then complete with hashlib's
       digests (both shipped configurations; the queue-manager unit bench the same at unit
       level)
     - implemented tests test_qm_reenable, test_qm_reenable_abort, test_qm_reenable_halt;
       unit test test_qm_reenable
   * - Q_DESC_INVALID
     - one descriptor per detail code 1 to 15 (reserved fields, op and alg codes, algorithm
       not allowed for the operation, illegal flags, context and key slot, out_len beyond the
       digest, address above bit 47, params where none are allowed, CHAIN and TREE
       parameters, KMAC aux_len0) and one per CHAIN and TREE descriptor rule (counter,
       second counter and feedback inside the template, feedback length, template size with
       its padding per block size, src_len and aux_len1 zero for CHAIN, leaves filling the
       source, node length, children, height and index inside the template, TREE out_len,
       scratch alignment), each with one failing check: DESC_INVALID with its detail code
       from the model, no data read or write; at the unit, the same rules with accepted
       descriptors at every bound and random valid CHAIN and TREE descriptors with length and
       parameter-byte mutations
     - implemented test test_desc_invalid; unit test test_qm_invalid (dv/unit/qm)
   * - Q_UNSUPPORTED
     - valid HMAC and CHAIN descriptors beside the invalid ones: UNSUPPORTED, no output, on a
       build whose FEATURE bit of the function is clear; this release sets every function bit,
       so the test expects the model's status instead (KEY_EMPTY with no key loaded,
       CTX_INVALID with no midstate in the slot)
     - implemented test test_desc_invalid
   * - Q_IRQ_PER_CQ
     - irq_cq_o of a queue rises within 400 cycles of the record of an irq-flagged job or of
       a completion the queue manager writes without running the job (DESC_INVALID, DESC_BUS),
       and never on a polling queue except after such a direct completion; directed: a lone
       valid and a lone DESC_INVALID job with the irq flag each raise it
     - implemented test test_bulk_all_queues, test_bus_errors, test_desc_invalid
   * - Q_ENGINE_ENABLE
     - doorbells rung while the engine is disabled start no read until it is enabled
     - implemented test test_read_util
   * - Q_ADDRESS_48BIT
     - rings and buffers above 4 GiB (region chosen per seed up to bit 46)
     - implemented test test_smoke, test_bulk_all_queues (by seed)
   * - UC2_CHAIN
     - CHAIN jobs on every queue at once under random latency, reordering and backpressure on
       all five AXI channels: midstates of 0, 1 and 2 prefix blocks made by HASH parts (first
       set, last clear), several chains per midstate; random templates (1 byte up to one block
       with its padding), counter widths 1 to 4 at one or two offsets, feedback of 1 to digest
       bytes anywhere (overlapping the counter: the counter wins), first counter values near
       the wrap, steps 1, 2, random and 255 (SHA-256 and SHAKE256 once each), last-step
       output lengths 0, truncated or any XOF length; SHA-256, SHA-512, SHAKE256 with every
       prefix length and every other algorithm CHAIN accepts once (Secure-boot: three of
       them). Each output against the model, each step recomputed with hashlib from the
       model's message prefix || T_i. Not checked here: the pass sequence inside the cluster
       (the chain sequencer's unit bench does); the context-store reads per job are counted
       by test_cts_ctx_reads (CTS_CTX_READS)
     - implemented test test_chain (model: test_chain_step_by_step_against_hashlib,
       test_chain_prediction_step_by_step in dv/model); unit test test_cts_chain_random,
       test_cts_chain_offsets, test_cts_chain_steps (dv/unit/cts_chain: every pass descriptor
       and message of the chain sequencer against the contract model), test_core_midstate
       (dv/unit/core: SHA-2 and Keccak passes from the midstate store), test_sr_mid
       (dv/unit/cluster_ctx: midstate restore)
   * - UC2_TREE
     - TREE jobs on every queue at once under random latency and backpressure: leaf counts 1,
       2, 3, 4, 5, 7, 8, 9, 16, 31, 33, 64, 100, 255 (Secure-boot 1, 2, 3, 5, 8, 33, 64) and
       the 4,096-leaf tree of test_tree_perf; node lengths 16, 24, 32 and 64 on SHA-256,
       SHA-512 and SHAKE256 (64 where the digest has it); midstates of 0 to 2 prefix blocks;
       children, height byte and 32-bit index at random offsets of a random-length template
       (height and index unused now and then, overlaps allowed: the later field wins); out_len
       0 or node_len; random source and destination offsets. The root against the model (the
       stack evaluation of the contract, itself checked against an independent recursive RFC
       6962 evaluation in dv/model), every node against hashlib; the one-leaf root is the leaf.
       Not checked here: spill (UC2_TREE_SPILL), lane 1 of the tree's core
     - implemented test test_tree, test_tree_perf (model: test_tree_against_recursive_rfc6962,
       test_tree_heights_and_indexes_of_a_small_tree, test_tree_4096_leaves_once)
   * - UC2_TREE_SPILL
     - the on-chip limit (smallest non-zero of stack_limit, EREG_TREE_LIMIT of the core and
       TREE_STACK_ENTRIES, at least 2): EREG_TREE_LIMIT 3 on every core with stack_limit 0, 1,
       2 and 5, then EREG_TREE_LIMIT 0 with stack_limit 2 and 4, trees of 33 to 255 leaves on
       SHA-256, SHA-512 and SHAKE256; every stack depth the limit forces out is written at
       scratch_addr + 64 d (one aligned 64-byte burst, ID class 2, only inside the job's
       scratch range), every scratch read comes after that entry's write and its BRESP (the
       spill-read ordering), every spilled job reads back, the completion record comes after
       every spill BRESP, roots and nodes checked; the register reads back. Not checked: the
       exact number of spill bursts (the refill policy is the sequencer's), spill entry
       contents. Cover points: WRITE, a spill AW (ID class 2) at the port; READ, a spill read
       (a read-DMA command with the spill flag, data-class IDs) loaded into its stream's
       splitter (``hce_cov_spill_chk``)
     - implemented test test_tree_spill
   * - UC2_TREE_SPILL_BUS
     - SLVERR on the spill write of the bottom entry: WRITE_BUS, one error-log record, HALT
       queue halts, a job behind it waits in the SQ (SQ_HEAD on it), completes after the
       restart; SLVERR on its spill read: DATA_BUS, no output, the next job of that CONTINUE
       queue completes; trees on the other queues finish meanwhile. Cover points: WRITE, an
       error BRESP of ID class 2; READ, a released beat of a spill read command with a bus
       error (``hce_cov_rdma_chk``, which keeps each stream's commands in release order)
     - implemented test test_tree_spill
   * - RAS_STACK_ECC
     - REG_INJECT with RAM_NODE_STACK and the core field, each core armed in turn with trees
       run one at a time until the flip fires: one bit corrected (root right, CORR_CNT[4]
       corrected >= 1, no uncorrectable event, no record); two bits: STACK_ECC, no output,
       error-log record with RAM_NODE_STACK and the detail (stack word address) as address,
       one uncorrectable event, HALT and restart. Not checked: the detail's value (the RAM
       address layout is the sequencer's), scrubbing of the node stacks
     - implemented test test_tree_stack_ecc
   * - CTS_CTX_INVALID
     - CHAIN and TREE jobs on a slot never written, a slot invalidated by REG_CTX_INVALIDATE,
       a midstate of another algorithm (SHA-512 for SHA-256, SHA3-256 for SHAKE256), a prefix
       with partial-block bytes, a finished SHAKE256 session (squeeze phase): CTX_INVALID,
       detail = slot, no output, one error-log record each; a one-leaf TREE on an empty slot
       reads no context and completes OK with the leaf; the good midstate serves later jobs;
       REG_CTX_VALID against the model
     - implemented test test_cts_ctx_invalid
   * - CTS_CTX_READS
     - the context-store READ requests of every cluster counted on the engine-side request
       ports over CHAIN and TREE jobs run alone (SHA-256, SHA-512, SHA3-256, SHAKE256; 2 to 9
       steps, 3 to 12 leaves): one restore per job, 11 READs for SHA-2 and 28 for Keccak,
       whatever the number of passes; a RAM_CTX single flip in the saved midstate context
       (SHAKE256 and SHA-256): corrected, one corrected event per CHAIN and TREE job (not per
       pass), outputs right; a double flip: CTX_ECC, detail = slot, record naming the context
       store, slot invalid, a later CHAIN job on the slot CTX_INVALID
     - implemented test test_cts_ctx_reads
   * - RAS_MIDSTATE_PARITY
     - REG_INJECT with RAM_MIDSTATE into the one core that long SHA-512 jobs leave free, the
       flip landing on the target's first midstate restore: single (SHA-256 CHAIN, SHA-512
       CHAIN, SHAKE256 CHAIN in a Keccak-only word, SHA3-256 TREE, SHA-256 TREE with a double):
       the next pass reloads the midstate (two restores counted on the request ports), the
       output is right, CORR_CNT[6] corrected + 1, no record; a flip into the half that a
       SHA-224/256 write does not store: nothing happens (one restore, no count); double
       (SHA-512 and SHAKE256 CHAIN): STATE_PARITY, detail halves 11, the word and bit 14, no
       output, record naming RAM_MIDSTATE with the word, uncorrectable + 1. The reliability
       matrix adds the single and double rows with HALT and CONTINUE. At unit level
       (test_core_mid_parity, dv/unit/core): the store's report per job lane (groups, word,
       multi), a lost flip, a clean restore clearing it, CORE_CLEAR, and the parity carried
       into the state bank by CORE_INIT with mid (the bank reports the flipped lane); through
       the cluster (test_cluster_mid_parity, dv/unit/cluster, the injection held armed until it
       fires): a reload, a second error in the same job landing on the reload (STATE_PARITY,
       detail with bit 14, records corr then uncorr), two groups, a SHA-224/256 lane-1 double
       (a reload), a clean chain without a record. At the top level a second error in one job
       is not placed (the CSRs cannot re-arm the injection within one step)
     - implemented test test_midstate_parity, test_reliability_matrix, test_core_mid_parity,
       test_cluster_mid_parity
   * - UC2_PAIRING_RATE
     - dual-lane pairing rate measured: the share of SHA-224/256 blocks run with both lanes
       busy, from the CORE_BLOCK commands (INFO in the perf file) on a random mix and on
       4 KiB SHA-256 jobs; ``test_pair_mix`` also requires that some blocks ran paired.
       Measured by ``make -C dv/top perf`` at Datacenter-RoT: 82.8 % on the random mix of
       ``test_pair_mix``, 97.1 % on the 4 KiB SHA-256 jobs of ``test_pair_perf``
     - implemented test test_pair_mix, test_pair_perf; tree jobs: test_tree_perf (dual-lane
       share of the tree's blocks); chain jobs: test_chain_perf (lanes used)
   * - DISP_PLACEMENT_RULE
     - every core-job offer against the placement rule of the unit interfaces (free lane
       beside a running SHA-224/256 job before an idle core, every other job on lane 0 of an
       idle core, oldest eligible first, a freed lane refilled within 16 eclk cycles while an
       eligible SHA-224/256 job waits; the pair hold of the dispatcher page, which withholds pair
       targets after eight pair placements while a job of the other class waits with no idle
       core), random SHA-224/256 mixed with every other mode on every queue at once, every digest
       checked; a starvation phase in which the pair hold must engage and a SHA-512 job must start
       before the SHA-256 backlog ends
     - implemented test test_pair_mix (the monitor runs in every test_pair_* test,
       test_parity_retry and test_reliability_matrix)
   * - UC3_HMAC_KMAC
     - HMAC over all six SHA-2 with keys of 0, 1, 55, 56, 63, 64 and random bytes loaded over
       the CSRs and the sideband port (random filler above the length, which must not be used),
       messages of 0 and 1 byte, within 9 bytes of k = 1, 2 blocks, at the padding limits, random
       to 8 KiB, random truncation, on every queue, SHA-224/256 jobs paired (some CORE_BLOCK with
       both lanes, some HMAC job on lane 1); KMAC128/256 and KMACXOF with S of 0..300 bytes
       (around the bytepad spill into a second rate block), keys of 0..64 bytes, output lengths
       1, 32, 64, the rate, one past it and several rate blocks; every output against the model
       (``hce_hash_model.hmac_job``/``kmac_job``), cryptography or pycryptodome, and a sample per
       algorithm against ``openssl mac`` (HMAC, KMAC with keys of 4 bytes or more); SLVERR and
       DECERR on an HMAC source read (DATA_BUS, no output) and output write (WRITE_BUS)
     - implemented test test_hmac, test_kmac
   * - UC3_KEY_READBACK_ZERO
     - key registers read as zero: KEY_DATA before a commit, after it, after jobs and at the
       end of the key tests
     - implemented test test_key_load (KEY_DATA, KEY_CTRL, KEY_ZEROIZE after loads),
       test_key_status (also test_hmac, test_kmac, test_key_load_mix)
   * - UC3_KEY_LOAD_PATH
     - loads and zeroizes over the CSRs and the sideband port, both at once (round robin, each
       source in order), KEY_STATUS and KEY_PENDING, SLVERR for a CSR commit or zeroize of a
       missing slot, a sideband offer of a missing slot taken and dropped
     - implemented test test_key_load; unit tests dv/unit/key, dv/unit/csr test_csr_key
   * - UC3_KEY_STORE_UNIT
     - ACQUIRE statuses and the policy table, FETCH beats, holders, kills, zeroize and load
       waiting for holders, generation, ECC and scrub of the key store against a cycle model
     - implemented unit tests dv/unit/key (Key store page)
   * - UC3_KEY_HYGIENE
     - after HMAC and KMAC jobs (KMAC with a 300-byte S) the CSR staging register, the
       sideband input register, the key-load FIFO storage, the parked-load register, the beat
       FIFOs and the clusters' beat buffers hold zero (white-box probes), and hold key bytes
       while beats flow; KEY_PENDING read as set during a burst of eight loads of one slot; a
       zeroize of a held slot with one of another slot behind it; the KEY_* detail field 0
     - implemented test test_key_hygiene; unit test dv/unit/key test_key_nonblock
   * - UC3_KEY_NONBLOCK
     - a load or zeroize waiting for the holders of its slot does not hold operations on other
       slots (written in their 9 cycles), a second operation of the waiting slot keeps its
       order
     - implemented unit test dv/unit/key test_key_nonblock, test_key_zeroize
   * - UC3_KEY_POLICY_EMPTY
     - KEY_EMPTY on a slot never loaded and on a zeroized one (HMAC and KMAC); KEY_POLICY for
       each policy bit (hmac_sha256 for SHA-224/256, hmac_sha512 for the SHA-384/512 family,
       kmac128, kmac256) with every other bit set, and OK with the bit alone; no output, one
       error-log record each
     - implemented test test_key_status
   * - UC3_ZEROIZE_MID_JOB
     - a sideband zeroize while an 8 KiB HMAC-SHA-512 job holds the slot: KEY_ZEROIZED, no
       destination byte written, the slot empty and not pending after the job released it
     - implemented test test_key_status, test_key_zeroize_race
   * - UC3_KEY_ECC
     - REG_INJECT (RAM_KEY) armed before a 64-byte key load: double-bit, the next HMAC job
       KEY_ECC with no output, slot invalid in KEY_STATUS, one uncorrectable key-store count,
       error-log record (RAM id 3), the next job KEY_EMPTY; single-bit, corrected on every FETCH
       and counted (KMAC one, HMAC two), both MACs correct
     - implemented test test_key_status
   * - UC3_CTX_INVALID_AFTER_ZEROIZE
     - an HMAC and a KMAC session whose key slot is zeroized after the FIRST part: reloaded
       with the same key, the later parts end CTX_INVALID (the generation changed, detail = the
       context slot), with the context resident on its core-lane and with it restored from the
       store (every core given other jobs in between); not reloaded, KEY_EMPTY
     - implemented test test_key_status
   * - UC3_KEY_SLOT_RANGE
     - KEY_CTRL commit and KEY_ZEROIZE of slot NUM_KEYS answer SLVERR and change nothing; a
       sideband load of that slot is taken and dropped; a descriptor key slot at NUM_KEYS is
       DESC_INVALID (detail 10)
     - implemented test test_key_status
   * - UC3_KEY_LOAD_MIX
     - CSR and sideband loads and zeroizes at the same time (each source on its own slots,
       two to four operations per slot back to back, new keys, lengths and policies) while
       HMAC and KMAC jobs run on every queue on the other slots; the next round's jobs on the
       rewritten slots show that each slot holds its source's last operation (MACs, KEY_EMPTY,
       KEY_POLICY); KEY_STATUS and KEY_PENDING against the model after every round
     - implemented test test_key_load_mix
   * - UC4_MAC_SESSIONS
     - 32 interleaved HMAC and KMAC sessions (Secure-boot: 8 on the four slots) over every
       queue: HMAC over all six SHA-2, KMAC128/256 and KMACXOF with SQUEEZE parts after the
       LAST, random chunks near block and rate boundaries, parts on one queue or spread; every
       output against the model and cryptography/pycryptodome over the whole message; then
       CTX_INVALID for another key slot than the session's, another algorithm, an HMAC part on a
       HASH session and the reverse, and a KMAC update of a squeeze-phase KMACXOF session
     - implemented test test_mac_sessions
   * - UC4_SESSIONS
     - 64 interleaved sessions (Secure-boot: 16, four at a time on the four slots, a new FIRST
       on a slot whose session ended) over every queue and every algorithm (SHA-2 all six,
       SHA-3, SHAKE, cSHAKE with empty, short and long N/S) with random chunk sizes (zero,
       partial and whole blocks, boundaries within 9 bytes of a block or rate boundary) and
       random truncation or XOF length on LAST; half the sessions on one queue back to back,
       half with each part on a random queue, submitted after the previous part's completion;
       every output against the model and one-shot hashlib/pycryptodome, FIRST and update
       parts OK with no output and nothing written; REG_CTX_VALID against the model
     - implemented test test_sessions
   * - UC4_CTX_INVALID
     - CTX_INVALID (detail = slot, no output, error-log record): update of a slot invalidated
       through REG_CTX_INVALIDATE, LAST with another algorithm, SQUEEZE of an absorb-phase
       context, update and LAST of a squeeze-phase context; the failing part changes nothing
       (the session goes on); a context slot at NUM_CONTEXTS is DESC_INVALID detail 9
     - implemented test test_sessions
   * - UC4_RESIDENCY_PERF
     - the latency of a session part whose context stays resident (parts back to back on an
       idle engine) against parts interleaved over 2 * NUM_CORES + 1 contexts, SHA-512 and
       SHA3-512 contexts: both means, the cycles saved per part and the resident-hit rate (the
       ctx_resident bit of each restoring part on the engine's core-job channel, read through
       the engine probes), INFO (``make perf``)
     - implemented test test_ctx_residency
   * - UC2_CTX_EARLY
     - sessions saved and restored from the first cycles after reset while the context store
       is zeroed slot by slot: the first save completes before the sweep ends
     - implemented test test_ctx_early; unit test dv/unit/ctx test_ctx_early
   * - UC2_CTX_DUAL_LANE
     - interleaved SHA-256 sessions over both lanes of the cores, every part restored and saved;
       eclk per part (INFO); the save/restore engine holds the core only for its core reads
       and writes
     - implemented test test_ctx_dual_lane; unit test dv/unit/cluster_ctx test_sr_hold
   * - UC4_RAS_DROPPED
     - RAS_DROPPED from every source of the engine RAS event collector (state bank, context
       store and its scrub, retry, key store and its scrub, node stack and its scrub), its
       sticky bits and clear; JOBS_DONE, JOBS_IN, JOBS_ABORTED
     - implemented unit tests dv/unit/eng_regs
   * - UC5_SINGLE_BIT_PER_RAM
     - single-bit injection in each protected RAM and the state-bank parity: corrected (the
       result is correct), counted (CORR_CNT corrected + 1), no error-log record, no error
       interrupt. Read buffer and descriptor buffer armed with no other traffic (the flip lands
       in the target's first written beat), the state bank into the core the lane monitor shows
       running the target; the context store when FEATURE shows sessions (the flip in the
       first word a saved update writes, restored by the last part after every core took a
       one-shot job); the node stacks are listed as not present and the key store (no job reads
       a key yet) as exercised by test_key_load's scrub rows (INFO lines)
     - implemented test test_reliability_matrix, test_parity_retry
   * - UC5_DOUBLE_BIT_PER_RAM
     - double-bit injection: only the affected job fails, completion status, error-log
       record, queue policy, other queues finish; in the descriptor prefetch buffer the
       descriptor completes DESC_ECC with tag 0, its exact SQ index and the buffer slot as
       detail (at the queue manager's ports: unit test test_qm_ecc, dv/unit/qm). At the top
       level per RAM present: DATA_ECC (read buffer), DESC_ECC with tag 0 (descriptor buffer),
       STATE_PARITY with the halves, bank lane and single-group flag as detail (state bank);
       CORR_CNT uncorrectable + 1, one error-log record with the RAM id, the error interrupt,
       HALT (later jobs wait for the restart, then complete) and CONTINUE (later jobs run);
       random traffic on every other queue after the flip finishes correctly
     - implemented test test_reliability_matrix, test_parity_retry
   * - UC5_PARITY_RETRY
     - a single state-bank parity group in a job lane's attempt: the lane is retried once (one
       ST_RETRY STATUS word seen by the monitor), completes OK with the correct digest,
       CORR_CNT[5] corrected + 1, no record. Cases: a 64-bit job; one lane of a paired
       SHA-256 core (only that lane retried); a double flip on a paired core (one group per job
       lane: both retried, + 2); a second flip in the retry (STATE_PARITY, the partner
       completes); two groups in a SHA-512 job on a HALT queue and a SHA3-256 job on a CONTINUE
       queue (STATE_PARITY, record, policy, restart). A retried job aborted while the
       dispatcher holds it waiting for a core (test_retry_wait_abort, Datacenter-RoT: the pair
       hold withholds the pair targets and an older whole-core job takes the freed core): one
       attempt, ST_RETRY then ABORTED, one corrected count, the queue halts and runs after the
       restart
     - implemented test test_parity_retry, test_retry_wait_abort
   * - UC5_SCRUB
     - scrubbing (SCRUB_CTRL) finds and repairs a single-bit flip in an idle RAM: the flip is
       injected into the one word a one-beat job writes (its read corrects and counts it and
       leaves the word flipped), then three scrub passes count it once more and no further
       (written back), no error-log record. Run for the read reorder buffer and the descriptor
       buffer (FEATURE bit 11), and for the context store (FEATURE bits 7 and 12: a single flip
       in a saved update, two scrub passes at interval 1 count it once, the last part then
       restores a clean context with no further count and the correct digest); before the
       scrub rows every slot the context rows used is saved again, since they leave flipped
       words in the store (a corrected read is not written back, a double-bit slot is
       invalidated as it is), which a scrubber would otherwise report. The test fails when
       FEATURE shows no scrubber at all. Double-bit rows (read buffer, descriptor buffer): the
       job's read ends it with its one record, and two scrub finds of the word afterwards add
       none (the job-seen word). One record per scrub-found word (test_scrub_one_record):
       context store, a double flip found by the scrubber (uncorrectable + 1, no record), then
       the restore: CTX_ECC and exactly one record, the job's; a second slot with the flip
       found, invalidated unread: exactly one no-job record (CTX_ECC, RAM_CTX, SQ 0xFFFF, tag
       0, a word address in the slot); descriptor buffer, a double flip in a descriptor held
       in the buffer by a halted queue, found by the scrubber, then launched by the restart:
       DESC_ECC and exactly one record; two later finds add none; key store
       (test_key_load): no record while the slot holds the key, one no-job record at its
       zeroize
     - implemented test test_reliability_matrix, test_scrub_one_record, test_key_load
   * - UC5_ERR_IRQ_OVERFLOW
     - the error interrupt for each logged uncorrectable event (raw, status, mask, output,
       RW1C); the log filled with 16 records, the 17th dropped with the overflow flag and the
       interrupt raised again, the 16 records popped in order, POP bit 8 clears the flag
     - implemented test test_reliability_matrix
   * - UC5_AXI_DESC_READ_ERROR
     - SLVERR and DECERR on a descriptor read, on every beat, on the tag's beat only and on
       two later beats only (SLVERR then DECERR and the reverse), the error beats carrying
       random non-zero data: DESC_BUS with the exact SQ index, tag 0 in the record and in its
       error-log record, detail the first non-OKAY RRESP (2 SLVERR, 3 DECERR), CQ interrupt;
       the neighbours in the same burst unaffected
     - implemented test test_bus_errors; unit test test_qm_bus_err (dv/unit/qm)
   * - UC5_AXI_DATA_READ_ERROR
     - SLVERR and DECERR on a source read: DATA_BUS, no output
     - implemented test test_bus_errors
   * - UC5_AXI_AUX_READ_ERROR
     - SLVERR and DECERR on the cSHAKE N/S read: DATA_BUS, no output
     - implemented test test_bus_errors
   * - UC5_AXI_WRITE_ERROR
     - SLVERR and DECERR on an output write: WRITE_BUS
     - implemented test test_bus_errors
   * - UC5_OTHER_QUEUES_UNAFFECTED
     - random traffic on the other queues finishes correctly during the errors
     - implemented test test_bus_errors
   * - UC5_ERROR_LOG
     - each non-OK completion leaves one error-log record (status, queue, SQ index, tag,
       address equal to the record's detail); the error interrupt (INTR_RAW bit 16 and
       irq_err_o) is raised
     - implemented test test_bus_errors
   * - UC5_HALT_RESTART
     - HALT policy. After a DATA_BUS job with short jobs behind it in the SQ, at most
       DISPATCH_WINDOW - 1 of them (those launched before the failing job's completion
       reached the queue manager) complete before the restart; once no job is in flight,
       SQ_HEAD is the first descriptor without a completion (descriptors fetched or granted
       but not launched stay in the SQ) and nothing completes while the queue stays halted.
       After a DESC_BUS descriptor nothing behind it completes, not even a descriptor
       submitted after the halt, and SQ_HEAD is the descriptor after it. After each restart
       the held descriptors are read again and complete. At the queue manager's ports, under
       random traffic, policies, restarts and aborts, every cycle: no job or DESC_* completion
       of a halted queue is offered, each descriptor leaves once in SQ order, the dropped
       ones are read again from the first one that has not left
     - implemented test test_bus_errors; unit test test_qm_halt_random (dv/unit/qm)
   * - UC5_CONTINUE_POLICY
     - CONTINUE policy: later descriptors of the failing queue complete
     - implemented test test_bus_errors
   * - UC5_RECORD_WRITE_ERROR
     - SLVERR on a completion-record write: error-log record (WRITE_BUS, address 0xFFFF),
       error interrupt (INTR_RAW bit 16 and irq_err_o), CQ tail not moved, queue halted
     - implemented test test_bus_errors
   * - CC_PAIRED_LANE_POISON_ABORT
     - one lane of a paired core poisoned or aborted mid-block while the other completes:
       at the core cluster's ports, one lane of a lockstep SHA-224/256 pair aborted at cycle
       offsets 0 to 67 into a block and mid-absorb (both lanes as the victim), ABORTED with no
       data, the other lane's digest, byte count and status checked, both lanes reused
       afterwards; a poisoned read beat on one job of a SHA-224/256 pair submitted together
       (DATA_BUS and DATA_ECC), the other job's digest checked (test_cluster_poison does not
       assert that the two jobs shared the core's lanes); at the top level two SHA-224/256 jobs
       that the monitor shows on the two lanes of one core at the same time, one reading an
       SLVERR or DECERR in mid-source (DATA_BUS, no output, its error-log record) or its queue
       aborted a random time after both started (ABORTED, or OK when its STATUS word was on
       its way), the partner's digest checked, the aborted queue restarted and both lanes used
       by a new pair
     - unit test test_cluster_abort, test_cluster_poison (dv/unit/cluster); implemented test
       test_pair_unpair
   * - CC_CTX_SAVE_PARTIAL_SQUEEZE
     - a context saved after a partial squeeze (LAST of SHAKE and cSHAKE sessions with a short
       out_len) resumed by SQUEEZE parts: saved positions inside a rate block, one byte before
       its end, exactly at its end, one byte past it, several blocks, out_len 0, LAST beside
       SQUEEZE; parts on one queue and alternating between queues; the stream byte-exact
       against the model and the sliced one-shot XOF
     - implemented test test_squeeze_resume
   * - CC_PAIRED_UNEVEN_LENGTH_SPILL
     - paired lanes of different lengths, one lane's length field spilling into an extra
       block: at the core cluster's ports, both lanes run k blocks in lockstep, then one
       message ends 55 to 63 bytes past a block boundary (its length field spills) and the
       other 0 to 55 bytes past it; checked from the core command channel that the shorter
       job's blocks ran in lockstep, the spill lane's extra block ran alone and the shorter
       job's status came first, both lane orientations, SHA-224 and SHA-256 mixed, besides
       every digest; at the top level pairs of k blocks + 56..63 bytes (every spill offset
       once) against k blocks + 0..55 bytes, SHA-224 and SHA-256 mixed, both submission orders,
       the monitor showing both jobs on one core at once and paired blocks while both ran
     - unit test test_cluster_dual (dv/unit/cluster); implemented test test_pair_unpair
   * - CC_ZEROIZE_RACES_QUEUED_JOB
     - a zeroize (CSR and sideband) of the slot of a queued MAC job, landing while the job
       waits in its queue (engine disabled): KEY_EMPTY; while it waits in the dispatcher window
       (every core busy, the monitor showing the job in the window after the zeroize landed):
       KEY_EMPTY; mid-block (HMAC-SHA-256 and KMAC256, after ten CORE_BLOCK commands of the
       job's lane on the core-command probe): KEY_ZEROIZED, also on one lane of a paired core
       while the other lane's HMAC job on another slot completes correctly; during the outer
       pass (the job lane's first CORE_INIT after its inner CORE_DIGEST): KEY_ZEROIZED. Each:
       no destination byte changed (guard pattern in and around the destination, which is no
       live buffer for the write monitor), one error-log record, the slot empty and not pending
       afterwards and usable again
     - implemented test test_key_zeroize_race
   * - CC_DOUBLE_BIT_CTX_BEFORE_RESTORE
     - a double-bit injection (REG_INJECT, RAM_CTX) into the save of a session's update, the
       cores then given other jobs so that no core-lane keeps the context resident, and the
       session's LAST queued behind them on a HALT-policy queue: CTX_ECC (detail = slot, no
       output), slot invalid in REG_CTX_VALID, one uncorrectable RAM_CTX count, error-log
       record (RAM id 2, address = slot), the queue halted until the restart (a descriptor
       behind it held), a later update of the slot CTX_INVALID; the other sessions (parts
       running meanwhile) and queues complete; a single-bit injection into another session's
       save is corrected on its restore, counted once, and its digest is right
     - implemented test test_ctx_ecc
   * - RST_ENGINE_DOMAIN_UNDER_TRAFFIC
     - eresetn alone asserted with jobs in flight on every queue
     - implemented test test_reset_under_traffic
   * - RST_ENGINE_DOMAIN_PORT_GUARD
     - eresetn alone with read bursts outstanding and a write burst open, the memory (not
       reset) answering them after the reset: offered AR/AW/W stay valid and stable until
       taken, no W beat with non-zero WSTRB for a burst accepted before the reset, every R
       and B of the old transactions taken, no new AR (AW) before their last R (B); the bound
       checkers clean; idle with every register at its reset value; fresh jobs correct
     - implemented test test_ereset_port
   * - RST_BUS_DOMAIN_UNDER_TRAFFIC
     - aresetn alone asserted with jobs in flight (the cover point takes the port's outstanding
       transactions of the cycle before the edge, since aresetn clears its counters at once)
     - implemented test test_reset_under_traffic
   * - RST_BOTH_UNDER_TRAFFIC
     - both resets asserted together with jobs in flight (traffic of the cycle before, as
       above)
     - implemented test test_reset_under_traffic
   * - RST_CLEAN_AFTER_RESET
     - after each reset: every register at its reset value (so idle, every queue disabled),
       no record or data write for dropped jobs, fresh traffic correct
     - implemented test test_reset_under_traffic
   * - RST_RANDOM_INITIAL_STATE
     - every register starts from a random value before reset (one simulator process per test,
       Verilator random reset, seed SEED)
     - implemented test test_smoke (and every test)
   * - AXI_PORT_RULES
     - INCR, full-width beats, no 4 KiB crossing, cache 0011, prot/lock/qos 0, WLAST
     - implemented test test_smoke (checked in every test)
   * - AXI_RECORD_AFTER_DATA_BRESP
     - a completion record only after every data BRESP of its job
     - implemented test test_bulk_all_queues (checked in every test)
   * - AXI_NO_STRAY_WRITE
     - no write outside live destination buffers and CQ rings, guard bytes intact
     - implemented test test_bulk_all_queues (checked in every test)
   * - SVA_BOUND_CHECKERS
     - the protocol checkers of dv/assert bound by their bind files
     - implemented test test_smoke (compiled into every test)
   * - PERF_LATENCY_320
     - 64-byte SHA-256, idle engine, 20-cycle memory (checked on the port): from the doorbell's
       AXI4-Lite write handshake to the BRESP handshake of the completion record <= 320 aclk
       (the specification's latency budget counts the record write with its response; the
       cycle of the record's last W beat and each step against the budget are printed too);
       worst of three runs; MISS fails at Datacenter-RoT, INFO on Secure-boot (``make perf``)
     - implemented test test_latency
   * - PERF_HMAC_LATENCY
     - 64-byte HMAC-SHA-256 (key in slot 0), idle engine, 20-cycle memory (checked on the
       port), doorbell write handshake to the record's BRESP, worst of three runs, with the
       timeline of port events; the requirements give no HMAC target, so the figure is INFO
       (``make perf``)
     - implemented test test_hmac_latency
   * - PERF_READ_UTIL_75
     - four concurrent SHAKE256 4 KiB jobs, 100-cycle memory (checked on the port): RVALID &&
       RREADY on >= 75% of aclk cycles of the data phase; MISS fails at Datacenter-RoT, INFO
       on Secure-boot (``make perf``)
     - implemented test test_read_util
   * - PERF_SHA256_DUAL_72
     - 4 KiB SHA-256 jobs on every queue with at least eight not yet started, 20-cycle memory:
       eclk per two 512-bit blocks per core <= 72, counted on the engine side from the
       CORE_BLOCK command handshakes of each cluster (span of a core's handshakes in the window
       over its two-block units, a single-lane command counting one half); MISS fails at
       Datacenter-RoT, INFO on Secure-boot (``make perf``). Measured by
       ``make -C dv/top perf``: 69.54 eclk (worst core 70.03) at Datacenter-RoT, 69.07 on
       Secure-boot
     - implemented test test_pair_perf
   * - PERF_SHA512_88 / PERF_SHAKE256_28
     - per-core block rates measured at the top level
     - planned
   * - Q_CQ_RATE
     - one queue of 64-byte SHA-256 jobs at a 100-cycle memory: completions per 1,000 aclk
       (INFO, ``make perf``); then a burst of DESC_INVALID descriptors on the queue: two to
       CPL_PER_QUEUE (4) records of the queue in flight at once; records written in CQ order,
       CQ_TAIL sampled during both runs never moves back and never passes a record without
       its BRESP
     - implemented test test_cq_rate
   * - Q_STATUS_DIRECT
     - per-queue STATUS while the records of direct completions (DESC_INVALID, and mixed with
       valid jobs) are being written at a 300-cycle write latency: not idle while any record
       is outstanding; once every descriptor has left the queue manager, the jobs-in-flight
       count covers every record still outstanding; idle with 0 at the end
     - implemented test test_status_direct
   * - Q_WRR_WORK_CONSERVING
     - DESC_INVALID descriptors (no engine), 5-cycle write latency, both queues backlogged;
       the rule: a queue without an eligible descriptor (or CQ slot) never holds a round and
       its unused credit is dropped at the round's end. Phase 1: queue A (weight 4, descriptor
       reads answered after 10 cycles) beside queue B (weight 8, after 100: it runs dry with
       credit left and a read in flight): A launches in every wait of B (a gap of 60 aclk or
       more between two B records while A has descriptors). Phase 2: A (weight 1) alone and
       beside B (weight 32, supply-limited): A's record rate beside B is at least 90 % of its
       rate alone (target of this plan; before the work-conserving arbiter A fell from 37.7
       to 1.0 records per 1,000 aclk there); rates, their ratio and the arrival-to-record
       delay of A's descriptors in the perf file. Measured at Datacenter-RoT by ``make -C
       dv/top TESTCASE=test_wrr_work_conserving``: A 37.7 alone, 37.4 beside B (ratio 0.99),
       B 37.7 records per 1,000 aclk; phase 1: A launched in both waits of B (20 records
       each); on Secure-boot (``CFG=secure_boot``) 37.4 alone, 35.7 beside B (ratio 0.96)
     - implemented test test_wrr_work_conserving
   * - DMA_SPILL_WRITE
     - spill bursts (header and eight words) between data bursts of their jobs, on every
       core, with AW/W backpressure and random BRESP latency, OKAY and SLVERR/DECERR: one AW
       at the header's address with AWID {IDC_SPILL, core}, 64 bytes, every strobe, the
       burst's bytes, at most two per core in flight; the job's record after its spill
       BRESPs, WRITE_BUS after a failed one; spill bytes never at the destination or in
       out_bytes; spill_done_cnt per core equal to the spill BRESPs taken
     - unit test test_wdma_spill (dv/unit/wdma); end to end with the tree sequencer:
       implemented test test_tree_spill (in the default set on both configurations: every
       spill write one 64-byte burst with ID class 2 inside the job's scratch range, WRITE_BUS
       after an SLVERR on a spill write); under load: implemented test test_tree_spill_credit
       (in the default set on both configurations: trees at limit 2 spilling on every core,
       the spill BRESPs held back by the memory, beside SHAKE256 jobs with 1 to 4 KiB outputs:
       every root, node and output against the model and hashlib, and in every aclk cycle no
       spill burst waiting at the write DMA's closed-burst head for its own core's room). INFO:
       the most spill bursts of a core owed a BRESP at once, 2 on every core on both
       configurations (``make -C dv/top TESTCASE=test_tree_spill_credit``, with and without
       ``CFG=secure_boot``), so the output arbiter's spill credit (five owed) is not reached
       with one tree per core; the credit is checked by the unit test
       test_wdma_spill_two_cores
   * - DMA_SPILL_READ_ORDER
     - spill reads held until the write DMA's count of the core's spill BRESPs reaches their
       sequence number (spill_seq_ok, wrapping past 255): no AR before, the stream's later
       commands wait behind them, other streams' commands do not wait, a core's spill reads
       issue in order, data through the normal read path. Cover point: a spill read loaded
       into its stream's splitter after waiting at least one cycle for its write's BRESP
       (``hce_cov_spill_chk``; spill reads carry data-class IDs, so the port does not show them)
     - unit test test_rdma_spill (dv/unit/rdma); end to end with the tree sequencer:
       implemented test test_tree_spill (in the default set on both configurations: every read
       of a scratch entry after the write of that entry and its BRESP, DATA_BUS after an SLVERR
       on a spill read)
   * - CSR_AXIL_ERESET
     - eresetn alone at 0 to 30 aclk after the handshake of a forwarded read, a forwarded
       write, eight local reads or a local write: each completes within 400 aclk, OKAY with
       the register's value or SLVERR with data 0; a read and a write arriving while the
       registers are in reset answer SLVERR with data 0 and no effect; reset values and OKAY
       accesses after the release; a job end to end afterwards
     - implemented test test_axil_ereset
   * - CSR_ID_FEATURES
     - ID, VERSION, CFG0..CFG3 against the build's parameters and the map; FEATURE bits 31:16
       zero, bits 0..2 set, bit 7 (sessions) and bits 3..6 (HMAC, KMAC, CHAIN, TREE) against
       the status of a probe job of each (UNSUPPORTED exactly when clear), bit 8 against the
       KEY_STATUS response, bits 14 and 15 set; FEATURE read-only; a write of a random value
       to every read-only register of the build answers SLVERR and leaves it unchanged, the
       registers whose writes are ignored answer OKAY (engine block also at unit level)
     - implemented tests test_csr_periphery, test_ro_writes; unit test test_eng_ro
   * - CSR_IRQ_COALESCE
     - per-CQ coalescing on a polling queue with irq-flagged jobs, irq_cq_o watched every
       cycle: threshold 0 and 1 raise it for every record; threshold 4 only at the 4th and
       8th record BRESP; threshold 8 with timer 400, two records, once at the first record's
       BRESP + 400; threshold 3 with a timer, three records together, once at the third; a
       write of IRQ_COAL clears the pending count; the fields read back
     - implemented test test_csr_periphery
   * - CSR_QUEUE_COUNTERS
     - CPL_CNT and ERR_CNT on two queues over two rounds of OK jobs and DESC_INVALID
       descriptors: every record counted, the non-OK ones in ERR_CNT, cleared by a write
     - implemented test test_csr_periphery
   * - PERF_CHAIN_2500
     - 16 SHA-256 chains of 15 steps from one cached midstate (one context slot, all queued
       with the engine disabled, then enabled), one SHA-256 block per step, 20-cycle memory:
       engine-side eclk from the first CHAIN job's dispatch to the last chain's STATUS word
       (lane monitor), target <= 2,500 at Datacenter-RoT (a miss fails the test; Secure-boot
       INFO)
     - implemented test test_chain_perf (``make -C dv/top perf``)
   * - PERF_TREE_4096
     - one 4,096-leaf SHA-256 tree (Secure-boot 1,024), 32-byte nodes, one-block prefix: eclk
       per node from the job's dispatch to its STATUS word, and the dual-lane share of the
       tree's CORE_BLOCK commands on its core (INFO; the requirements state no target)
     - implemented test test_tree_perf (``make -C dv/top perf``)
   * - CSR_RESET_VALUES
     - after every reset, every register the map fixes: identification, version and
       configuration words of the build, control, status, interrupt, RAS, injection and scrub
       registers, key data (reads 0), and every register of every queue
     - implemented test test_smoke (every test, in the base test), test_reset_under_traffic
   * - END_STATE_QUIESCENT
     - at the end of every test: each queue in use has no job in flight and is idle, its SQ
       head has reached the doorbell, its CQ tail sits after the last record written; the
       engine is idle (no leaked reservation, job id or descriptor)
     - implemented test test_smoke (every test, in the base test)
   * - RAS_NO_JOB_RECORD
     - an uncorrectable word reported by a scrubber (read buffer, descriptor buffer, engine
       scrub report) writes one no-job error-log record (ECC status, RAM id, word address,
       SQ index 0xFFFF); reports in one cycle give one record each in order; a full log holds
       one report per source and counts the next as dropped; error causes and their enables
     - unit test test_csr_rasrec (dv/unit/csr)
   * - RAS_SCRUB_BUS
     - scrubbing of the descriptor buffer and the read reorder buffer at interval 1 under
       traffic: no data changes, no event from never-written words, single-bit flips corrected
       and counted, double-bit flips poison and are reported; owner rules asserted by
       ``hce_scrub_chk``
     - unit test test_rdma_scrub (dv/unit/rdma); implemented test test_ras_paths
   * - RAS_ENG_INJECT
     - REG_INJECT to the state-bank parity of a core through the engine copy: the read is
       forwarded and shows the engine's arm, the job ends STATE_PARITY with one error-log
       record and one uncorrectable state-bank event; context registers answer from the
       engine registers
     - implemented test test_ras_paths
   * - CSR_IRQ_COALESCE
     - per-CQ interrupt after N completions or T cycles after the first, the count stopping
       the timer, a write dropping the pending count, other queues unaffected
     - unit test test_csr_coal (dv/unit/csr)
   * - CSR_QUEUE_COUNTERS
     - CPL_CNT and ERR_CNT per queue count the completion writer's record and error pulses
       and clear on a write; at the top level they equal the records written
     - unit test test_csr_coal (dv/unit/csr); implemented test test_ras_paths
   * - CSR_AXIL_ERESET
     - an engine-only reset with forwarded and local AXI4-Lite accesses open: every access
       completes (SLVERR in the reset), no request leaves in the reset, reset values after it
     - unit test test_csr_ereset (dv/unit/csr); implemented test test_ereset_axil (three
       streams of local and forwarded accesses across the reset beside job traffic; a lost
       response hangs a stream and fails the test by time-out)
   * - SAMPLE_STANDARDS
     - ML-KEM SampleNTT, ML-DSA RejNTTPoly and RejBoundedPoly (eta 2 and 4, with the value map)
       on random seeds: every coefficient equals the standard's algorithm (FIPS 203, FIPS 204,
       written byte by byte as there, hashlib's SHAKE)
     - unit test test_sampler_standards (dv/unit/sampler); model test
       test_hce_sample_model (dv/model); implemented tests test_sample, test_sample_perf
   * - SAMPLE_EDGES
     - every g with w = 1, w = g and q = 1 (w <= 8), q = 2^w; N ending exactly at a rate-block
       end and one before (mid-word); N = 1 and N = 1,024; both XOFs and both sizes
     - unit test test_sampler_edges (dv/unit/sampler); implemented test test_sample (random
       sets with w and q at their edges)
   * - SAMPLE_KEPT_PER_WORD
     - cover points: candidates kept per squeeze word, every count from 0 to the maximum of
       each g (16, 8, 6, 4, 3): the checker's covergroup (one coverpoint per g, one bin per
       count, each bin a part of the point in ``make coverage``) and the bench's own bins, which
       must all be hit
     - unit test test_sampler_cover_kept_counts (dv/unit/sampler)
   * - SAMPLE_BACKPRESSURE
     - output stalls up to 90 % and input gaps: no word lost, repeated or reordered; a started
       output burst is never interrupted (``a_burst_dense``)
     - unit test test_sampler_backpressure (dv/unit/sampler); implemented test test_sample
       (AXI backpressure on all five channels)
   * - SAMPLE_MIXED
     - SAMPLE jobs beside bulk hash and XOF jobs on every queue at once, both configurations
     - implemented test test_sample
   * - SAMPLE_DESC_INVALID
     - DESC_INVALID with its detail for every bad SAMPLE parameter (algorithm, flags, out_len,
       w, q, N, g, coefficient size, map and its g, w, q, reserved bits and bytes, auxiliary
       lengths), between valid SAMPLE jobs
     - implemented test test_sample_invalid
   * - SAMPLE_ERRORS
     - SLVERR and DECERR on the seed read (DATA_BUS, no output), a write error (WRITE_BUS), a
       single state-bank parity flip (one retry, OK, one corrected count) and a double flip
       (STATE_PARITY, log record), an abort mid-job (only a prefix of the coefficients
       written), restart. The WRITE_BUS part is taken at the completion writer
       (``hce_cov_smp_chk``): the STATUS word of a job whose write fails is OK
     - unit test test_sampler_kill (dv/unit/sampler); implemented test test_sample_errors
   * - SAMPLE_RATE
     - target: one SHAKE128 rate block per at most 28 eclk per core while sampling (ML-KEM
       SampleNTT and ML-DSA RejNTTPoly, N = 1,024); INFO: eclk and aclk of one ML-KEM-768 and
       one ML-DSA-65 matrix A over every queue, eclk per polynomial per core
     - unit test test_sampler_throughput (dv/unit/sampler); implemented test
       test_sample_perf (``make -C dv/top perf``)
   * - VFY_MISMATCH_FIRST / VFY_MISMATCH_MIDDLE / VFY_MISMATCH_LAST
     - recompute option (:doc:`units/verify`): a data mismatch between the primary's and the
       copy's output at the first, at a middle and at the last DATA word of the job; nothing
       of the burst that holds it is written, one ST_FAULT word with the word index (cover
       properties of ``hce_vfy_cmp_chk``)
     - unit tests test_vfy_cmp_directed and test_vfy_cmp_random (dv/unit/vfy_cmp);
       implemented test test_vfy_cover (top level: a verified SHAKE256 job with a 128-byte
       output, one burst; the silent fault armed before the job for the first word, and armed
       a swept number of eclk after the run's CORE_BLOCK command, lane 15 into the copy's core
       for the last word and lane 8 into the primary's core for the middle word, until the
       flip lands in the permutation's last round; every attempt's word index against the
       model's first differing word for a flip after each round; each ST_FAULT with no byte
       written, record count 0, one error-log record, one count on the primary's core)
   * - VFY_TIMEOUT / VFY_ERROR_END
     - a run without a word for the compare time-out; a non-OK STATUS of the primary
       (``VFY_ERROR_END__PRM``) and of the copy (``VFY_ERROR_END__CPY``)
     - unit tests test_vfy_cmp_directed and test_vfy_cmp_random (dv/unit/vfy_cmp)

Recompute top-level tests (checked by the tests themselves; they are not cover properties,
so they are not rows of the cover-point table above):

* VFY_RANDOM_TRAFFIC: recompute option: verified and unverified jobs of every kind at once (hashes
  in all fixed-output modes, SHAKE and cSHAKE of any output length, HMAC, KMAC and KMACXOF, SAMPLE,
  CHAIN, TREE without spill, multi-part sessions), queues with the VERIFY policy, the descriptor's
  verify flag on other queues, unverified queues; DYNAMIC, then RESERVED on a random core;
  backpressure on all five channels and reordering. Every result against the model; every
  destination byte written once (a copy word written as well doubles the count); each job's stamp as
  its policy and flag say; one primary and one copy per verified attempt, on two cores, the copy at
  least 2 eclk later, the peers named; under RESERVED no primary or unverified job on the reserved
  core and every copy on it; every kind verified and OK in each phase; implemented test
  test_vfy_random (monitor ``hce_vfy_monitor``).
* VFY_ERROR_ENDS: recompute option: SLVERR and DECERR on a verified job's source read (DATA_BUS, no
  output, one record each); a double-bit read-buffer flip in its first source beat (DATA_ECC); a
  verified HMAC on an empty key slot (KEY_EMPTY); a single-group parity flip in the copy's run (the
  whole job retried: two attempts of a primary and a copy, ST_OK, output written once); a queue
  abort while a verified job's primary and copy both run (ABORTED, the queue halts, a later
  descriptor waits for the restart); a mismatch in the middle of a 4,000-byte SHAKE256 output from a
  silent fault armed into the primary's or the copy's core while both run (both runs killed,
  ST_FAULT kind 0, the destination holds exactly the record's count of the model's output and that
  count is at most the word index; one record, one count on the primary's core, VFY_FAULT_LAST,
  ERR_CAUSE_FAULT); then traffic on every queue correct; implemented test test_vfy_abort.
* VFY_PAIRING: recompute option: SHA-224/256 copies pair with copies, with other jobs' primaries and
  with unverified jobs under DYNAMIC (each counted from the paired CORE_BLOCK commands and the
  lanes' core-job takes); under RESERVED every paired command on the reserved core runs two copies;
  a copy never pairs with its own primary; implemented test test_vfy_pairing.
* VFY_ONE_READ: recompute option: each source byte read once for both runs of a verified job; each
  part of a source overwritten in memory once its first read has returned: no false ST_FAULT, every
  digest the model's of the original message; implemented test test_vfy_one_read (passes with the
  one read stream of ``hce_vfy_fork``).
* VFY_SESSION_SAVE: recompute option: a silent fault in one run of a verified FIRST or update part
  ends ST_FAULT and leaves the slot as before the part (valid bit and contents: the LAST part gives
  the digest without the faulted part; an invalid slot stays invalid); implemented test
  test_vfy_session_fault (fails until the context store's staging buffer and save compare are built;
  dv/known_failures.txt).
* VFY_TREE_SPILL: recompute option: verified TREE jobs at stack limit 2 against unverified twins:
  the same spill writes (count and bytes; the copy's spill bursts never written), the model's root;
  implemented test test_vfy_tree_spill (not expected to pass until the spill compare and the copy's
  spill count are built; dv/known_failures.txt).
* VFY_RATES: recompute option, ``make -C dv/top CFG=datacenter_rot_verify perf``: the dual-lane
  SHA-256 figure (as test_pair_perf measures) and the SHAKE256 rate per core with every queue VERIFY
  (INFO), and the same figures unverified in the same build against their targets (72 eclk per two
  blocks, a miss fails; the SHAKE256 rates are INFO, the 28-eclk target being the cluster bench's);
  implemented test test_vfy_perf.
