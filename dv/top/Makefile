# Top-level tests of Abacus-HCE: pyuvm on cocotb, Verilator, assertions on (--assert), every
# protocol checker and bind file of dv/assert compiled in, every register started from a random
# value (--x-initial unique, +verilator+rand+reset+2, seed SEED), fixed stimulus seeds.
#
#   make                       default set on Datacenter-RoT (CFG=datacenter_rot)
#   make CFG=secure_boot       default set on Secure-boot (shorter)
#   make CFG=datacenter_rot_2r Datacenter-RoT with two SHA-2 rounds per cycle (CI runs the subset
#                              TOP_ARGS_datacenter_rot_2r of the top Makefile; test_pair_perf's
#                              target there is 40 eclk per two blocks per core)
#   make TESTCASE=test_smoke   one test (or a space-separated list of test modules)
#   make perf                  only the measurements (PERF_TESTS: test_latency, test_read_util,
#                              test_pair_perf, the pairing rate of test_pair_mix, test_cq_rate,
#                              test_ctx_residency, test_chain_perf, test_tree_perf,
#                              test_hmac_latency, test_sample_perf, test_chain_shake_perf,
#                              test_chain_perf_var)
#   make mac                   the keyed-MAC and key-store tests (MAC_TESTS)
#   make SEED=7                another Verilator seed for the random initial register state
#   make HCE_COVERAGE=1        coverage build (line, branch, cover points; make coverage)
#   make TEST_SEED=9           replace every test's fixed stimulus seed (extra random runs)
#   make LONG=1                long variants of test_pair_mix and test_pair_unpair (about four
#                              times the jobs; not in the CI budget)
#   make -j2                   run tests in parallel (one simulator process per test)
#
# Each test runs in its own simulator process, so each starts from its own random register
# state. Results: $(BUILD_DIR)/results_<cfg>_<test>.xml (a test whose simulator left no results
# gets a failing one), logs <test>_<cfg>.log, measured figures perf_<cfg>_<test>.txt. The
# target fails when any test fails.
#
# Default set (the same tests on both configurations, shorter stimulus on Secure-boot; sized
# for a CI budget of about 8 minutes per configuration including the Verilator build, measured
# about 5.5 minutes at Datacenter-RoT and 3.5 at Secure-boot on one core):
#   test_smoke                SHA-256 and SHA3-256 end to end
#   test_bulk_all_queues      every mode on every queue at once, every length within 9 bytes of
#                             a block or rate boundary (k = 0..2 blocks and one far k up to
#                             8 KiB per block size; Secure-boot k = 0..1 and one far k for
#                             SHA-256), random lengths to 8 KiB, random XOF lengths, cSHAKE N/S,
#                             backpressure on all five AXI channels, reordering, interleaving
#   test_unaligned            every source/destination byte offset, page-crossing buffers
#   test_bus_errors           SLVERR/DECERR on descriptor, source and cSHAKE N/S reads and on
#                             output writes beside clean traffic on the other queues; DESC_BUS
#                             tag 0 with random data on error beats; HALT window, SQ_HEAD while
#                             halted, CONTINUE, restart, error log, failed record write
#   test_desc_invalid         every DESC_INVALID detail code, UNSUPPORTED, interrupts
#   test_fence                FENCE ordering
#   test_wrr_share            WRR shares of backlogged queues with different weights
#   test_reset_under_traffic  engine domain alone, bus domain alone and both, under traffic,
#                             then register reset values and clean operation
#   test_queue_abort          abort of a busy queue before launch, with jobs running and
#                             unfrozen: ABORTED/OK rule, halt, late descriptor held, restart
#   test_queue_disable        disable of a busy queue: jobs in flight complete, the others
#                             never do, other queues keep completing, SQ head and CQ tail 0,
#                             re-enable on the same and on fresh rings
#   test_qm_reenable          a queue disabled and enabled again (SQ_TAIL and CQ_HEAD 0) while
#                             its descriptor read is held: no read, no job and no record until
#                             the next doorbell, then fresh SHA-256 jobs complete (hashlib)
#   test_qm_reenable_abort    the same with an abort written before the disable: no ABORTED
#                             record, not halted after the re-enable
#   test_qm_reenable_halt     the same during the prefetch flush of a halt (DESC_INVALID on a
#                             HALT queue, a second read held): HALT clear, SQ_HEAD 0
#   test_ereset_port          eresetn alone with AXI bursts outstanding and the memory still
#                             answering: port guard rules, then clean operation
#   test_pair_mix             random SHA-224/256 mixed with every other mode on all queues,
#                             lane-occupancy monitor on (placement rule, refill, pairing rate)
#   test_pair_unpair          one lane of a pair poisoned or aborted mid-block, uneven pair
#                             lengths with the length field spilling into an extra block
#   test_parity_retry         state-bank parity injection: single group retried and counted,
#                             two groups STATE_PARITY with log record, HALT/CONTINUE, restart
#   test_reliability_matrix   every injection point present (single and double), AXI errors,
#                             policies, restart, scrubbing, error interrupt, log overflow
#   test_disp_pairing         SHA-224/256 jobs among SHA-512 and SHA3 jobs on every queue: all
#                             digests, both lanes of a core assigned at some point (pairing)
#   test_sessions             64 interleaved multi-part sessions (Secure-boot 16, 4 at a time)
#                             over every queue and algorithm, random chunks near block
#                             boundaries, parts on one queue or spread; CTX_INVALID cases
#   test_squeeze_resume       SHAKE/cSHAKE contexts saved after a partial squeeze, resumed by
#                             SQUEEZE parts at every position of a rate block
#   test_ctx_ecc              double-bit error in a context about to be restored (CTX_ECC, slot
#                             invalid, error log, HALT), single-bit corrected and counted
#   test_ctx_residency        resident vs restored session parts (figures, also `make perf`)
#   test_cq_rate              completions per 1,000 aclk of one queue, records in flight, CQ
#                             tail order (figure, also `make perf`)
#   test_status_direct        per-queue STATUS while direct completions' records are written
#   test_wrr_work_conserving  a queue waiting for descriptors with WRR credit does not hold the
#                             launch stage (rate and arrival-to-launch delay of another queue)
#   test_axil_ereset          AXI4-Lite accesses open at and arriving during an eresetn alone
#   test_cq_reopen            SLVERR on a record write with records in flight behind it: CQ
#                             closed, tail kept, every lost completion logged; the recovery,
#                             restart, then correct records from CQ_TAIL twice around the ring
#   test_retry_pass           parity retry of a long SHAKE256 job with its first attempt's
#                             writes outstanding: other jobs' output words pass while the retry
#                             waits (longest wait and retry hold as INFO)
#   test_session_bus_errors   session parts with failed source reads (first, update, a first on
#                             a slot holding a context) and destination writes (fixed-output
#                             and XOF last): what the slot keeps, the parts after them
#   test_csr_periphery        ID, CFG and FEATURE against the build, CQ interrupt coalescing
#                             (count and timer), per-queue completion and error counters
#   test_ro_writes            every read-only register of the build written: SLVERR, value
#                             unchanged; the "writes ignored" registers answer OKAY
#   test_key_load             key loads and zeroizes over the CSRs and the sideband port (both
#                             at once), KEY_STATUS, KEY_PENDING, read-back zero, SLVERR for
#                             missing slots, scrub of single- and double-bit key-store flips
#   test_latency, test_read_util, test_pair_perf  the measurements (also `make perf`)
#   test_vfy_traffic, test_vfy_latency, test_vfy_silent  (CFG=datacenter_rot_verify only)
#                             verified traffic in both placement modes; the verified 64-byte
#                             SHA-256 latency, target <= 330 aclk (also `make perf` there); the
#                             silent-fault rows (primary, copy, unverified control)
#   test_vfy_random           (verify only) every job kind verified and unverified (hashes,
#                             XOFs, HMAC, KMAC, SAMPLE, CHAIN, small TREE, sessions) in DYNAMIC
#                             and RESERVED placement, policy and descriptor flag, backpressure
#   test_vfy_abort            (verify only) poison on the shared read, queue abort with both
#                             runs active, kill in the middle by a silent fault on either run
#   test_vfy_pairing          (verify only) SHA-224/256 copies pairing with copies, primaries
#                             and unverified jobs (DYNAMIC); copies with copies (RESERVED)
#   test_vfy_cover            (verify only) mismatch at the first, a middle and the last word
#   test_vfy_one_read         (verify only) each source byte read once for both runs, memory
#                             changed after its read: no false ST_FAULT (needs the read DMA's
#                             LEAD/FOLLOW pairing; dv/known_failures.txt until it lands)
#   test_vfy_session_fault    (verify only) a faulted save of a verified session part: ST_FAULT,
#                             the slot as before the part (needs the save compare; known failure)
#   test_vfy_tree_spill       (verify only) verified TREE jobs at stack limit 2 against
#                             unverified twins (needs the spill compare; known failure)
#   test_vfy_perf             (verify only) dual-lane and SHAKE256 rates unverified (targets)
#                             and with every queue VERIFY (INFO; also `make perf` there)
#   test_vfy_mem_change, test_vfy_poison  (CFG=datacenter_rot_verify only) one read stream:
#                             source rewritten after each burst's read (ST_OK, first-read
#                             digest, each block read once); SLVERR/DECERR on the shared read
#                             (both runs DATA_BUS)
#   test_chain_shake_perf     eight SHAKE256 chains of 15 steps from one midstate (INFO figure,
#                             also `make perf`)
#   test_midstate_parity      RAM_MIDSTATE injection: single reloads the midstate from the
#                             context store, double ends STATE_PARITY; record, counters
#   test_cts_ctx_reads        context-store reads per CHAIN/TREE job (one restore; none for a
#                             SHA-512 or Keccak CHAIN job whose midstate the core kept); RAM_CTX
#                             single and double flips in a midstate context, RAM_MIDSTATE flips
#                             in a kept midstate
# Not yet in the default set (they need the chain and tree sequencers; dv/known_failures.txt):
#   test_chain                CHAIN jobs on every queue: random templates, counters, feedback,
#                             1..255 steps, midstates of 0..2 blocks, many algorithms
#   test_tree                 TREE jobs on every queue: leaf counts 1..255, node lengths 16..64
#   test_tree_spill           node-stack limits (EREG_TREE_LIMIT, stack_limit) forcing spill,
#                             spill ordering, SLVERR on a spill write (WRITE_BUS) and read
#                             (DATA_BUS), HALT/CONTINUE
#   test_tree_stack_ecc       node-stack injection: single corrected, double STACK_ECC
#   test_cts_ctx_invalid      CHAIN/TREE midstate CTX_INVALID cases
#   test_chain_perf           16 SHA-256 chains of 15 steps, target <= 2,500 eclk (`make perf`)
#   test_chain_perf_var       the same chains with the feedback at byte 0 and at the end of the
#                             template, SHA-512 and SHAKE256 chains: INFO figures (`make perf`)
#   test_chain_faults         paired SHA-224/256 chains: queue abort of one, poison on one
#                             template read, a parity retry inside a step, 1 and 255 steps,
#                             both counter offsets over the feedback
#   test_chain_faults_wide    SHA-384/512 and Keccak chains (direct feedback): queue abort,
#                             poison on the template read, a parity retry inside a step, 1 and
#                             255 steps, both counter offsets over the feedback
#   test_tree_perf            4,096-leaf SHA-256 paired trees (two- and one-block nodes): eclk
#                             per node and dual-lane share, both checked for the two-block one
#   test_tree_pair_random     SHA-224/256 trees of 1..4,096 leaves under pairing, HASH beside
#   test_tree_pair_spill      paired trees at limit 2 and 3: spill-entry bytes, burst count
#   test_tree_pair_ecc        node-stack injection on paired trees: exact word address, middle
#   test_tree_pair_kill       queue abort in the middle of a paired tree, restart, other queue
#   test_tree_pair_lane_ecc   two-bit node-stack flips in the middle of paired trees until each
#                             lane's message builder has read one: exact word address in the
#                             STACK_ECC detail and record, HASH jobs beside it unaffected
#   test_tree_spill_credit    every core spilling at limit 2, spill BRESPs held, beside SHAKE256
#                             output bursts: every output right, no spill burst waits at the
#                             write DMA's head for its own core's room (the most spill bursts
#                             owed per core is an INFO figure)
# Keyed-MAC and key-store tests (in the default set; MAC_TESTS and `make mac` run only these):
#   test_hmac                 HMAC over the six SHA-2, keys 0..64 bytes over CSRs and sideband,
#                             boundary and random lengths to 8 KiB, truncation, paired lanes
#   test_kmac                 KMAC128/256 and KMACXOF, S 0..300 bytes, outputs past one rate
#   test_mac_sessions         interleaved multi-part HMAC, KMAC and KMACXOF sessions, CTX_INVALID
#   test_key_status           KEY_EMPTY, KEY_POLICY per policy bit, KEY_ZEROIZED, KEY_ECC
#                             (single and double injection), read-back zero, CTX_INVALID after a
#                             zeroize between parts, slot NUM_KEYS
#   test_key_zeroize_race     zeroize in the queue, in the dispatcher window, mid-block and in
#                             the outer pass; no destination byte written
#   test_key_load_mix         CSR and sideband loads at once beside MAC traffic on every queue
#   test_hmac_latency         64-byte HMAC-SHA-256 latency (INFO, no target; also `make perf`)
# SAMPLE (rejection sampling) tests (in the default set):
#   test_sample               SAMPLE jobs (ML-KEM, ML-DSA and random parameter sets) mixed with
#                             bulk jobs on every queue, backpressure, reordering
#   test_sample_invalid       DESC_INVALID for every bad SAMPLE parameter, between valid jobs
#   test_sample_errors        seed read SLVERR/DECERR (DATA_BUS), output write error
#                             (WRITE_BUS), state-bank parity single (retried) and double
#                             (STATE_PARITY), abort mid-job (only a prefix written), restart
#   test_sample_perf          eclk per SHAKE128 block while sampling (target <= 28), ML-KEM-768
#                             and ML-DSA-65 matrix A in eclk and aclk, eclk per polynomial
#   test_key_hygiene          no key byte left in the staging, sideband, key-load FIFO, parked,
#                             beat FIFO or beat buffer registers after use (white-box probes);
#                             KEY_PENDING seen during a load burst; zeroize of a held slot
#   test_ctx_early            sessions saved and restored while the context store is still
#                             zeroed after reset (first save before the sweep ends)
#   test_ctx_dual_lane        interleaved SHA-256 sessions over both lanes, every part
#                             restored and saved: eclk per part (INFO, also `make perf`)
#   test_locks                inj_en_i low, an armed injection dropped, INJ_LOCK, SIDEBAND_ONLY
#                             and KEY_CSR_LOCK refusals with their counts and error causes
#   test_session_ns_errors    cSHAKE first parts whose N || S read fails (SLVERR, DECERR): the
#                             slot keeps what it held, beside a clean session
# AXI4-Stream inline path (configuration datacenter_rot_inline only; the top Makefile's
# TOP_ARGS_datacenter_rot_inline runs them; not in the default set):
#   test_inline_regs          profile and global registers, enable gating s_axis_tready
#   test_inline_errors        disabled and unknown TIDs, a packet longer than the buffer,
#                             packet-buffer injection, flush with the output held
#   test_inline_random        random packets in both modes against hashlib (needs RECORD)
#   test_inline_append        random APPEND HASH packets of 0 to 8 KiB, too-long, TID errors
#   test_inline_latency       64-byte SHA-256 APPEND latency, INFO
#   test_inline_perf          4 KiB SHA-256 APPEND back to back, target <= 72 eclk per two
#                             blocks per core (measured as test_pair_perf measures)
#   test_inline_mixed         memory jobs beside APPEND packets, both checked
#   test_inline_ereset        engine-only reset with packets held: the egress offer stays,
#                             every held packet leaves in order (digest or ABORTED)
#   test_inline_ereset_held   engine-only reset with the packet table full, one packet whole
#                             in the input skid buffer and the next first beat held back: that
#                             packet hashed after the reset, the held beat not taken while
#                             INL_CTRL.enable is 0, every packet OK with its digest
#   test_inline_enable_toggle INL_CTRL.enable toggled while packets stream: no assertion fires
#   test_inline_status_count  INL_STATUS count, idle and flush-busy bits while packets wait with
#                             m_axis_tready low, past the wrap of the table pointers (INL_FREE
#                             tells a packet that left the table inside the egress output)
# Every test checks the reset value of every register after reset and the idle state at its
# end, from random initial register contents.
#
# Measurements and their rule: test_latency (64-byte SHA-256, idle engine, 20-cycle memory,
# doorbell write handshake to the completion record's BRESP, target <= 320 aclk),
# test_read_util (four SHAKE256 4 KiB jobs, 100-cycle memory, valid read data on >= 75 % of
# aclk cycles) and test_pair_perf (4 KiB SHA-256 jobs with eight or more not yet started,
# eclk per two 512-bit blocks per core from the CORE_BLOCK command handshakes counted on the
# engine side, target <= 72) print the figure, its target and PASS or MISS. The pairing rate
# (share of SHA-224/256 blocks run with both lanes busy) of test_pair_mix is INFO. The targets
# are specified at Datacenter-RoT: there a MISS fails the test (the lead lists it as a known
# issue). On Secure-boot the figure is printed with the Datacenter-RoT target and the word INFO,
# and does not decide the test.

# make TREE_JOBS=2 CFG=secure_boot TESTCASE="test_tree_dual ..." runs tests on the build with two
# tree contexts per core; test_tree_dual (two trees on one core at once) needs that build.
BUILD_DIR ?= $(abspath ../../build/test/top)
CFG ?= datacenter_rot
# TREE_JOBS=2: hce_top built with two tree contexts per core (not a shipped configuration,
# doc/units/cts_tree.rst, Two jobs on one core); its build, logs and results go to
# $(BUILD_DIR)/tree_jobs2.
TREE_JOBS ?= 1
ifneq ($(TREE_JOBS),1)
override BUILD_DIR := $(BUILD_DIR)/tree_jobs$(TREE_JOBS)
endif
SEED ?= 1
LONG ?= 0

RTL_DIR ?= $(abspath ../../rtl)
ASSERT_DIR ?= $(abspath ../assert)
MODEL_DIR := $(abspath ../model)

DEFAULT_TESTS := test_smoke test_bulk_all_queues test_unaligned test_bus_errors \
                 test_desc_invalid test_fence test_wrr_share test_reset_under_traffic \
                 test_queue_abort test_queue_disable test_ereset_port test_disp_pairing \
                 test_pair_mix test_pair_unpair test_parity_retry test_reliability_matrix \
                 test_latency test_read_util test_ras_paths test_pair_perf test_ereset_axil
DEFAULT_TESTS += test_sessions test_squeeze_resume test_ctx_ecc test_ctx_residency \
                 test_cq_rate test_status_direct test_wrr_work_conserving test_axil_ereset \
                 test_csr_periphery test_key_load
DEFAULT_TESTS += test_chain test_tree test_tree_spill test_tree_stack_ecc test_cts_ctx_invalid \
                 test_chain_perf test_tree_perf
DEFAULT_TESTS += test_hmac test_kmac test_mac_sessions test_key_status test_key_zeroize_race \
                 test_key_load_mix test_hmac_latency
DEFAULT_TESTS += test_sample test_sample_invalid test_sample_errors test_sample_perf
DEFAULT_TESTS += test_cq_reopen
DEFAULT_TESTS += test_retry_pass
DEFAULT_TESTS += test_session_bus_errors
DEFAULT_TESTS += test_key_hygiene
DEFAULT_TESTS += test_ctx_early test_ctx_dual_lane
DEFAULT_TESTS += test_ro_writes
DEFAULT_TESTS += test_chain_shake_perf
DEFAULT_TESTS += test_midstate_parity
DEFAULT_TESTS += test_cts_ctx_reads
DEFAULT_TESTS += test_tree_pair_random test_tree_pair_spill test_tree_pair_ecc test_tree_pair_kill
DEFAULT_TESTS += test_chain_perf_var test_chain_faults test_chain_faults_wide
DEFAULT_TESTS += test_locks test_session_ns_errors
DEFAULT_TESTS += test_clk_gate
DEFAULT_TESTS += test_scrub_one_record test_retry_wait_abort
DEFAULT_TESTS += test_tree_pair_lane_ecc test_tree_spill_credit
DEFAULT_TESTS += test_qm_reenable test_qm_reenable_abort test_qm_reenable_halt
PERF_TESTS := test_latency test_read_util test_pair_perf test_pair_mix
PERF_TESTS += test_cq_rate test_ctx_residency test_chain_perf test_tree_perf test_hmac_latency
PERF_TESTS += test_sample_perf
PERF_TESTS += test_ctx_dual_lane
PERF_TESTS += test_chain_shake_perf
PERF_TESTS += test_chain_perf_var
PERF_TESTS += test_clk_gate
# The recompute option's tests (CFG=datacenter_rot_verify only): verified traffic and the
# verified job's latency figure (also `make perf` in that configuration).
VFY_TESTS := test_vfy_traffic test_vfy_latency test_vfy_silent
VFY_TESTS += test_vfy_random test_vfy_abort test_vfy_pairing test_vfy_cover test_vfy_perf \
             test_vfy_one_read test_vfy_session_fault test_vfy_tree_spill \
             test_vfy_mem_change test_vfy_poison
ifeq ($(CFG),datacenter_rot_verify)
PERF_TESTS += test_vfy_latency test_vfy_perf
endif
# Keyed MACs and the key store (make mac runs only these).
MAC_TESTS := test_hmac test_kmac test_mac_sessions test_key_status test_key_zeroize_race \
             test_key_load_mix test_hmac_latency
MAC_TESTS += test_key_hygiene
TESTS := $(if $(TESTCASE),$(TESTCASE),$(DEFAULT_TESTS))
override TESTCASE :=

# NETLIST=<file>: run the tests on a gate-level netlist of hce_top (make gl-smoke) in place of
# the RTL, with the ASAP7 RAM macro models; no assertion binds, only the top-level ports public.
NETLIST ?=
SIM_BUILD := $(BUILD_DIR)/sim_build_$(CFG)$(if $(NETLIST),_gl)
results = $(BUILD_DIR)/results_$(CFG)_$(1).xml

ifeq ($(HCE_SIM),)
# ------------------------------------------------------------------------------------------------
# Outer level: build once, then one simulator process per test.
# ------------------------------------------------------------------------------------------------
.DEFAULT_GOAL := test
.PHONY: test perf mac build

test: $(addprefix run-,$(TESTS))
	@$(MAKE) --no-print-directory summary SUMMARY_TESTS="$(TESTS)"

perf: $(addprefix run-,$(PERF_TESTS))
	@$(MAKE) --no-print-directory summary SUMMARY_TESTS="$(PERF_TESTS)"

mac: $(addprefix run-,$(MAC_TESTS))
	@$(MAKE) --no-print-directory summary SUMMARY_TESTS="$(MAC_TESTS)"

build:
	@mkdir -p $(BUILD_DIR)
	@$(MAKE) --no-print-directory HCE_SIM=build sim-build

run-%: build
	@rm -f $(call results,$*) $(BUILD_DIR)/perf_$(CFG)_$*.txt
	@echo "running $* ($(CFG)), log $(BUILD_DIR)/$*_$(CFG).log"
	-@$(MAKE) --no-print-directory HCE_SIM=run HCE_TEST=$* sim \
	  > $(BUILD_DIR)/$*_$(CFG).log 2>&1
	@test -f $(call results,$*) || printf '%s%s%s\n' \
	  '<testsuites><testsuite name="$*"><testcase name="$*" classname="$*">' \
	  '<failure message="the simulator left no results; see $*_$(CFG).log"/>' \
	  '</testcase></testsuite></testsuites>' > $(call results,$*)

.PHONY: summary
summary:
	@fail=0; for t in $(SUMMARY_TESTS); do \
	  f=$(BUILD_DIR)/results_$(CFG)_$$t.xml; \
	  if grep -q '<failure\|<error' $$f; then echo "FAIL  $$t ($(CFG))"; fail=1; \
	  else echo "PASS  $$t ($(CFG))"; fi; \
	  if [ -f $(BUILD_DIR)/perf_$(CFG)_$$t.txt ]; then sed 's/^/      /' \
	    $(BUILD_DIR)/perf_$(CFG)_$$t.txt; fi; \
	done; [ $$fail -eq 0 ]

else
# ------------------------------------------------------------------------------------------------
# Inner level (HCE_SIM=build: compile; HCE_SIM=run: one test): cocotb's Verilator flow.
# ------------------------------------------------------------------------------------------------
SIM ?= verilator
TOPLEVEL_LANG := verilog
COCOTB_TOPLEVEL := hce_top
COCOTB_TEST_MODULES := $(HCE_TEST)
COCOTB_HDL_TIMEUNIT := 1ns
COCOTB_HDL_TIMEPRECISION := 1ps
COCOTB_RESULTS_FILE := $(call results,$(HCE_TEST))

# Every protocol checker of dv/assert and every bind file (units and hce_top_bind.sv).
ASSERT_ARGS := $(sort $(wildcard $(ASSERT_DIR)/*_chk.sv)) \
               $(sort $(wildcard $(ASSERT_DIR)/*_bind.sv))

ifeq ($(NETLIST),)
VERILOG_SOURCES := $(ASSERT_ARGS)
COMPILE_ARGS += -F $(RTL_DIR)/hce.f -F $(RTL_DIR)/cfg/$(CFG).f
COMPILE_ARGS += --assert -Wno-fatal --x-assign unique --x-initial unique
COMPILE_ARGS += $(CURDIR)/hce_top_public.vlt
ifneq ($(TREE_JOBS),1)
COMPILE_ARGS += -GTREE_JOBS=$(TREE_JOBS)
endif
else
VERILOG_SOURCES := $(NETLIST)
COMPILE_ARGS += -F $(RTL_DIR)/tech/asap7/model/model.f
COMPILE_ARGS += -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique
COMPILE_ARGS += $(CURDIR)/hce_top_gl.vlt
endif
COMPILE_ARGS += -CFLAGS -O1
COCOTB_PLUSARGS += +verilator+rand+reset+2 +verilator+seed+$(SEED)
# HCE_COVERAGE=1 (make coverage): line, branch and cover-point counts, one file per test.
ifeq ($(HCE_COVERAGE),1)
COMPILE_ARGS += --coverage-line --coverage-user
# The coverage-point registration is one function per module otherwise (tens of thousands of
# statements at the top level), which the C++ compiler takes tens of minutes over; split it.
COMPILE_ARGS += --output-split-cfuncs 1000
COCOTB_PLUSARGS += +verilator+coverage+file+$(BUILD_DIR)/coverage_$(CFG)_$(HCE_TEST).dat
endif
# The RTL is a compile dependency only of the build step, so that parallel test runs never
# rebuild the model under each other.
ifeq ($(HCE_SIM),build)
CUSTOM_COMPILE_DEPS := $(shell find $(RTL_DIR) $(ASSERT_DIR) -name '*.sv' -o -name '*.f' \
                         2>/dev/null) $(CURDIR)/hce_top_public.vlt $(CURDIR)/hce_top_gl.vlt \
                         $(NETLIST)
endif

export PYTHONPATH := $(CURDIR):$(MODEL_DIR):$(PYTHONPATH)
export HCE_CFG := $(CFG)
export HCE_TREE_JOBS := $(TREE_JOBS)
export HCE_TEST_SEED := $(TEST_SEED)
export HCE_LONG := $(LONG)
export HCE_PERF_FILE := $(BUILD_DIR)/perf_$(CFG)_$(HCE_TEST).txt

include $(shell cocotb-config --makefiles)/Makefile.sim
# cocotb's Verilator flow marks every signal public (--public-flat-rw), which turns off most of
# Verilator's optimizations; the tests use the top-level ports and the read-only engine probes
# of the lane monitor (hce_top_public.vlt).
COMPILE_ARGS := $(filter-out --public-flat-rw,$(COMPILE_ARGS))

.PHONY: sim-build
sim-build: $(SIM_BUILD)/Vtop

$(SIM_BUILD): | $(BUILD_DIR)
$(BUILD_DIR):
	mkdir -p $@
endif
