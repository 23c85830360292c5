# Unit test of one core cluster (cocotb + Verilator, assertions on, random initial state).
#   make                      default test set, 128-bit read data
#   make AXI_DATA_W=64        the same with 64-bit read data
#   make CORE_ID=3            another core position (read-command stream = {CORE_ID, lane})
#   make both                 the default set at both widths
#   make perf                 throughput only: prints the three figures with their targets
#                             (SHA-512 <= 88 eclk per 1024-bit block, dual-lane SHA-256 <= 72
#                             per two 512-bit blocks, SHAKE256 <= 28 per 1088-bit block, 4 KiB
#                             messages); fails on a miss
#   make sweep                complete length sweep: every length within 9 bytes of every
#                             block/rate boundary up to 8 KiB, every mode; about three hours in
#                             one process (up to 2 KiB: 12 minutes), not in CI. HCE_SWEEP_ALGS=
#                             sha256,shake128 limits the modes, HCE_SWEEP_MAX=2048 the length.
#                             To split it over processes, build first (make), then start one
#                             make sweep per mode list: they share the simulator build and
#                             must not rebuild it at once
#   make long                 long fields (beyond 64 KiB); not in CI
#   make full                 the cluster built with every FEAT_* bit (HMAC, KMAC, CHAIN, TREE):
#                             key_status (failing ACQUIREs, abort before the answer, zeroize
#                             while held), mac (HMAC-SHA2 and KMAC/KMACXOF against hmac and
#                             pycryptodome, both lanes), mac_session (HMAC and KMAC session
#                             parts, KMACXOF squeeze parts, a key reloaded between parts),
#                             chain (every algorithm, both lanes, the lockstep figure in
#                             cluster_chain_perf_w<W>.txt, aborts), tree (every algorithm, 1
#                             to 200 leaves, spills at on-chip limits of 2 to 5, aborts),
#                             kmac_key (KMAC with S of 0..300 bytes, key beats offered back to
#                             back: none waits on the key port)
#   make COCOTB_TEST_FILTER=test_cluster_dual   one test
#   make MASKED=1             the core built with MASKED_KECCAK (own build and results): the
#                             default set plus masked (masked jobs of every Keccak mode and
#                             KMAC against hashlib / pycryptodome with reseeds, the masked
#                             SHAKE256 / KMAC256 figures against <= 80 eclk per block, seed
#                             starvation and the entropy time-out); make perf MASKED=1 prints
#                             the masked figures too
#   make SHA2_RPC=2           the core built with two SHA-2 rounds per cycle (own build and
#                             results); make perf SHA2_RPC=2 checks the option's targets
#                             (SHA-512 <= 48 eclk per block, dual-lane SHA-256 <= 40 per two
#                             blocks, single-lane SHA-256 <= 40 per block)
#
# Default set (CI runs it at AXI_DATA_W=128 and 64), every test with a cycle watchdog and a
# progress watchdog, every output byte, word layout and STATUS word checked against hashlib /
# pycryptodome and the independent model:
#   modes        the twelve fixed-output modes (SHAKE at 256/512 bits) and cSHAKE with random
#                N and S; every length within 9 bytes of a block or rate boundary for k = 0, 1,
#                2 blocks and of the SHA-2 length-field spill point; a deterministic sample of
#                the boundaries up to 8 KiB (four per mode, offsets -9..9 rotating over the
#                modes) and 8 KiB; random lengths; random read gaps and stalls, command stalls,
#                output backpressure
#   xof          SHAKE/cSHAKE output lengths 1 to beyond five rate blocks and 0 (the default
#                length at the cluster: no level of the engine outputs 0 XOF bytes), random N
#                and S up to several hundred bytes
#   dual         SHA-224/256 pairs of unequal lengths: lockstep pairs where one lane's length
#                field spills into an extra block while the other finishes (lane masks checked
#                on the core command channel), short pairs, refill stream, lane rules
#   abort        one lane of a lockstep pair aborted at cycle offsets 0..67 of a block while
#                the other completes; 64-bit and Keccak jobs aborted mid-block, mid-absorb,
#                after the reads, with output held, during output; idle-lane abort
#   burst_abort  a lane of a pair aborted inside its open output burst while the other lane's
#                STATUS word waits: both statuses right, no hang
#   poison       poisoned beats (bus and ECC) on one lane of a pair, SHA-512, SHAKE, cSHAKE aux
#   reset        reset mid-block at cycle offsets (pair, SHA-512, Keccak), under absorb and
#                stalled output, random resets; clean jobs after each
#   unsupported  HMAC, KMAC, CHAIN, TREE and the xof flag: UNSUPPORTED, no data, no read, no
#                context request; back-to-back unsupported jobs with a SHA-256 job offered
#                early (lane rules)
#   parity       injected state-bank flips (one and two groups, 64-bit, Keccak, each half of a
#                pair, retry clear and set): ST_RETRY (one group, first attempt, no event) or
#                STATE_PARITY with one uncorr par_evt_o record, that lane's job only;
#                par_inj_fired_o once per injection
#   session      multi-part sessions against a behavioural context store (random ready and
#                response delay, uncorrectable words): every algorithm, zero-length and
#                partial chunks, SHA-224/256 on both lanes, cSHAKE prefix in the first part,
#                SQUEEZE parts, residency, restore failures, random mixes with one-shot jobs
#   session_abort aborts at random points of session parts (restore, absorb, output, save):
#                ABORTED with nothing written or OK when past the save's first write; the
#                session continues after the part is run again
#   retry        parity-retry rule: flips found only by the Keccak digest copy (also with XOF
#                output beyond one rate block, where the next PERMUTE reads the held lane
#                again), by the save check, two reports in one attempt (the second after the
#                kill)
#   perf         the three throughput figures (as make perf)
#   chaos        random aborts, poison, stalls and backpressure over short jobs of every mode
#   key_status, mac, mac_session  HMAC and KMAC (the package has FEAT_HMAC, FEAT_KMAC): see
#                make full
#   chain        CHAIN jobs (the package has FEAT_CHAIN): see make full
#   tree         TREE jobs (the package has FEAT_TREE): see make full
# Only `make sweep` covers every boundary length up to 8 KiB of every mode; only `make long`
# covers messages beyond 64 KiB, 20,000-byte XOF output and an S of 9,000 bytes (3-byte
# left_encode).

BUILD_DIR  ?= $(abspath ../../../build/test/cluster)
AXI_DATA_W ?= 128
CORE_ID    ?= 0
RTL_DIR    := $(abspath ../../../rtl)
DV_DIR     := $(abspath ../..)

comma := ,
empty :=
space := $(empty) $(empty)

# MASKED=1: the core built with MASKED_KECCAK (own build and results; the seed source runs).
MASKED          ?= 0
SIM             ?= verilator
TOPLEVEL_LANG   ?= verilog
COCOTB_TOPLEVEL := hce_cluster_tb_top
DEFAULT_TESTS   := modes xof dual abort burst_abort poison reset unsupported parity perf chaos \
                   session session_abort retry chain tree key_status mac mac_session \
                   mid_parity clkgate mid_zero
# MASKED=1 adds the masked Keccak tests (test_cluster_masked: equality, perf, time-out).
ifeq ($(MASKED),1)
DEFAULT_TESTS += masked
endif
COCOTB_TEST_MODULES ?= $(subst $(space),$(comma),$(addprefix test_cluster_,$(DEFAULT_TESTS)))
# FEATURES (hex, hce_pkg FEAT_* bits) overrides the functions the cluster runs; empty: the
# package's HCE_FEATURES.
FEATURES   ?=
SHA2_RPC   ?= 1
RPC_TAG    := $(if $(filter 2,$(SHA2_RPC)),_r2)
MSK_TAG    := $(if $(filter 1,$(MASKED)),_m)
FEAT_TAG   := $(if $(FEATURES),_f$(FEATURES))$(RPC_TAG)$(MSK_TAG)
SIM_BUILD       := $(BUILD_DIR)/sim_build_w$(AXI_DATA_W)_c$(CORE_ID)$(FEAT_TAG)
COCOTB_RESULTS_FILE := $(BUILD_DIR)/results_w$(AXI_DATA_W)_c$(CORE_ID)$(FEAT_TAG).xml

# Bound checkers written by the designers, when present (USE_BINDS=0 leaves them out).
USE_BINDS ?= 1
ifeq ($(USE_BINDS),1)
BIND_FILES := $(wildcard $(DV_DIR)/assert/hce_cluster_bind.sv $(DV_DIR)/assert/hce_core_bind.sv \
              $(DV_DIR)/assert/hce_core_rctl_bind.sv)
CHECKER_FILES := $(if $(BIND_FILES),$(wildcard $(addprefix $(DV_DIR)/assert/, \
                   hce_hs_chk.sv hce_onehot_chk.sv hce_core_chk.sv hce_cluster_chk.sv \
                   hce_core_rctl_chk.sv)))
endif

CORE_F    ?= $(RTL_DIR)/core/core.f
CLUSTER_F ?= $(RTL_DIR)/cluster/cluster.f

VERILOG_SOURCES := $(CHECKER_FILES) $(abspath hce_cluster_tb_top.sv) $(BIND_FILES)
COMPILE_ARGS += -F $(RTL_DIR)/pkg/pkg.f
COMPILE_ARGS += -F $(RTL_DIR)/tech/tech.f
COMPILE_ARGS += -F $(RTL_DIR)/common/common.f
COMPILE_ARGS += -F $(CORE_F)
COMPILE_ARGS += -F $(CLUSTER_F)
COMPILE_ARGS += -GCORE_ID=$(CORE_ID) -GAXI_DATA_W=$(AXI_DATA_W)
COMPILE_ARGS += -GSHA2_ROUNDS_PER_CYCLE=$(SHA2_RPC)
COMPILE_ARGS += -GMASKED_KECCAK=$(MASKED)
COMPILE_ARGS += $(if $(FEATURES),-GFEATURES=$(shell printf %d 0x$(FEATURES)))
COMPILE_ARGS += -Wno-fatal --x-assign unique --x-initial unique
EXTRA_ARGS   += --assert
SIM_ARGS     += +verilator+rand+reset+2 +verilator+seed+11
CUSTOM_COMPILE_DEPS := $(wildcard $(RTL_DIR)/pkg/*.sv $(RTL_DIR)/tech/*.sv $(RTL_DIR)/common/*.sv \
                         $(RTL_DIR)/core/*.sv $(RTL_DIR)/cluster/*.sv $(RTL_DIR)/*/*.f \
                         $(DV_DIR)/assert/*.sv $(dir $(CORE_F))*.sv $(dir $(CLUSTER_F))*.sv)

export BUILD_DIR
export HCE_CORE_ID := $(CORE_ID)
export HCE_FEATURES := $(FEATURES)
export HCE_SHA2_RPC := $(SHA2_RPC)
export HCE_MASKED := $(MASKED)
export PYTHONPATH := $(abspath .):$(abspath ../core):$(DV_DIR)/model:$(PYTHONPATH)

.DEFAULT_GOAL := sim

# HCE_COVERAGE=1 (make coverage): line, branch and cover-point counts into $(BUILD_DIR).
ifeq ($(HCE_COVERAGE),1)
EXTRA_ARGS += --coverage-line --coverage-user
# Split the coverage-point registration function (one large function otherwise, slow to compile).
COMPILE_ARGS += --output-split-cfuncs 1000
SIM_ARGS += +verilator+coverage+file+$(BUILD_DIR)/coverage.dat
endif

include $(shell cocotb-config --makefiles)/Makefile.sim

.PHONY: both perf sweep long full
both:
	$(MAKE) AXI_DATA_W=128
	$(MAKE) AXI_DATA_W=64

perf:
	@rm -f $(BUILD_DIR)/cluster_perf_w$(AXI_DATA_W)$(RPC_TAG).txt
	@$(MAKE) COCOTB_TEST_MODULES=test_cluster_perf$(if $(filter 1,$(MASKED)),$(comma)test_cluster_masked) \
	    $(if $(filter 1,$(MASKED)),COCOTB_TEST_FILTER='test_cluster_perf|test_cluster_masked_perf') \
	    COCOTB_RESULTS_FILE=$(BUILD_DIR)/results_perf_w$(AXI_DATA_W)_c$(CORE_ID)$(FEAT_TAG).xml; \
	  rc=$$?; echo "cluster throughput (4 KiB messages, AXI_DATA_W=$(AXI_DATA_W)," \
	    "SHA2_ROUNDS_PER_CYCLE=$(SHA2_RPC), MASKED_KECCAK=$(MASKED)):"; \
	  cat $(BUILD_DIR)/cluster_perf_w$(AXI_DATA_W)$(RPC_TAG).txt 2>/dev/null || \
	    { echo "no figures measured"; rc=1; }; \
	  if [ "$(MASKED)" = 1 ]; then cat $(BUILD_DIR)/cluster_perf_masked_w$(AXI_DATA_W).txt \
	    2>/dev/null || { echo "no masked figures measured"; rc=1; }; fi; \
	  exit $$rc

SWEEP_TAG := $(subst $(comma),_,$(if $(HCE_SWEEP_ALGS),_$(HCE_SWEEP_ALGS)))

sweep:
	$(MAKE) COCOTB_TEST_MODULES=test_cluster_sweep \
	  COCOTB_RESULTS_FILE=$(BUILD_DIR)/results_sweep_w$(AXI_DATA_W)_c$(CORE_ID)$(SWEEP_TAG).xml

# Functions beyond HASH (HMAC, KMAC, CHAIN, TREE and the key store): the cluster built with
# every FEAT_* bit set, their tests.
FULL_FEATURES := ffff
FULL_TESTS    := key_status mac mac_session chain tree kmac_key

full:
	$(MAKE) FEATURES=$(FULL_FEATURES) \
	  COCOTB_TEST_MODULES=$(subst $(space),$(comma),$(addprefix test_cluster_,$(FULL_TESTS)))

long:
	$(MAKE) COCOTB_TEST_MODULES=test_cluster_long \
	  COCOTB_RESULTS_FILE=$(BUILD_DIR)/results_long_w$(AXI_DATA_W)_c$(CORE_ID).xml
