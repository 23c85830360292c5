# Unit test of the unified core and the squeeze unit (cocotb + Verilator).
#   make                      default test set
#   make COCOTB_TEST_FILTER=test_core_perf   one test
#   make perf                 throughput only (test_core_perf): prints the measured figures
#                             with their targets (SHA-512 <= 88 eclk per block, dual-lane
#                             SHA-256 <= 72 per block pair, SHAKE256 <= 28 per rate block);
#                             fails on a miss
#   make BUILD_DIR=...        put the simulator build and results elsewhere
#   make SHA2_RPC=2           the core built with two SHA-2 rounds per cycle (own build and
#                             results); make perf SHA2_RPC=2 checks the option's targets
#                             (SHA-512 <= 48 eclk per block, dual-lane SHA-256 <= 40 per block
#                             pair, single-lane SHA-256 <= 40 per block)
#   make SINJ=1               the core built with the silent-fault injection (SILENT_INJ, build
#                             option VERIFY; own build and results): runs test_core_sinj
#   make MASKED=1             the core built with MASKED_KECCAK = 1 (own build and results):
#                             the default set plus masked, masked_perf and masked_parity;
#                             make perf-masked (masked SHAKE256 and KMAC256 <= 80 eclk per
#                             block), make leak (fixed-versus-random leakage test, 2,000 runs),
#                             make leak-mutants (its two deliberate test bugs, each on a copy)
# The default set includes save_bb: block-buffer reads of the save port (words and SHA-224/256
# pairs), the Keccak save check (st_chk_i) and par_inj_fired_o; midstate: the midstate store
# (st_wr_mid_i, CORE_INIT with mid, SHA-2 and Keccak) under chain-step and tree-node passes;
# mid_parity: its parity report, injection and the parity carried into the state bank.

BUILD_DIR ?= $(abspath ../../../build/test/core)
RTL_DIR   := $(abspath ../../../rtl)
DV_DIR    := $(abspath ../..)

SIM             ?= verilator
TOPLEVEL_LANG   ?= verilog
COCOTB_TOPLEVEL := hce_core_tb_top
comma := ,
empty :=
space := $(empty) $(empty)
DEFAULT_TESTS   := sha2 random keccak dual squeeze save_restore abort abort_window reset parity \
                   perf save_bb midstate mid_parity
SINJ            ?= 0
ifeq ($(SINJ),1)
DEFAULT_TESTS   := sinj
endif
# MASKED=1 adds the masked Keccak tests (the leakage test runs alone: make MASKED=1 leak).
ifeq ($(MASKED),1)
DEFAULT_TESTS   += masked masked_perf masked_parity
endif
COCOTB_TEST_MODULES ?= $(subst $(space),$(comma),$(addprefix test_core_,$(DEFAULT_TESTS)))
SHA2_RPC        ?= 1
MASKED          ?= 0
RPC_TAG         := $(if $(filter 2,$(SHA2_RPC)),_r2)$(if $(filter 1,$(SINJ)),_sinj)
RPC_TAG         := $(RPC_TAG)$(if $(filter 1,$(MASKED)),_masked)
SIM_BUILD       := $(BUILD_DIR)/sim_build$(RPC_TAG)
COCOTB_RESULTS_FILE := $(BUILD_DIR)/results$(RPC_TAG).xml

# Bound checkers written by the unit's designers, when present (USE_BINDS=0 leaves them out).
USE_BINDS ?= 1
ifeq ($(USE_BINDS),1)
BIND_FILES := $(wildcard $(DV_DIR)/assert/hce_core_bind.sv $(DV_DIR)/assert/hce_core_rctl_bind.sv)
CHECKER_FILES := $(if $(BIND_FILES),$(wildcard $(addprefix $(DV_DIR)/assert/, \
                   hce_hs_chk.sv hce_onehot_chk.sv hce_core_chk.sv hce_core_rctl_chk.sv)))
ifeq ($(MASKED),1)
BIND_FILES += $(DV_DIR)/assert/hce_keccak_masked_bind.sv
CHECKER_FILES += $(DV_DIR)/assert/hce_keccak_chi_masked_chk.sv
endif
endif

VERILOG_SOURCES := $(CHECKER_FILES) $(abspath hce_core_tb_top.sv) $(BIND_FILES)
COMPILE_ARGS += -F $(RTL_DIR)/pkg/pkg.f
COMPILE_ARGS += -F $(RTL_DIR)/tech/tech.f
COMPILE_ARGS += -F $(RTL_DIR)/common/common.f
CORE_F ?= $(RTL_DIR)/core/core.f
COMPILE_ARGS += -F $(CORE_F)
COMPILE_ARGS += -GSHA2_ROUNDS_PER_CYCLE=$(SHA2_RPC)
COMPILE_ARGS += -GSILENT_INJ=$(SINJ)
COMPILE_ARGS += -GMASKED_KECCAK=$(MASKED)
COMPILE_ARGS += -Wno-fatal --x-assign unique --x-initial unique
EXTRA_ARGS   += --assert
SIM_ARGS     += +verilator+rand+reset+2 +verilator+seed+7
CUSTOM_COMPILE_DEPS := $(wildcard $(RTL_DIR)/pkg/*.sv $(RTL_DIR)/tech/*.sv $(RTL_DIR)/common/*.sv \
                         $(RTL_DIR)/core/*.sv $(RTL_DIR)/*/*.f $(DV_DIR)/assert/*.sv \
                         $(dir $(CORE_F))*.sv)

export BUILD_DIR
export HCE_SHA2_RPC := $(SHA2_RPC)
export HCE_MASKED := $(MASKED)
export PYTHONPATH := $(abspath .):$(DV_DIR)/model:$(PYTHONPATH)

# HCE_COVERAGE=1 (make coverage): line, branch and cover-point counts into $(BUILD_DIR).
ifeq ($(HCE_COVERAGE),1)
EXTRA_ARGS += --coverage-line --coverage-user
SIM_ARGS += +verilator+coverage+file+$(BUILD_DIR)/coverage.dat
endif

include $(shell cocotb-config --makefiles)/Makefile.sim

.PHONY: perf
perf:
	@rm -f $(BUILD_DIR)/core_perf$(RPC_TAG).txt
	@$(MAKE) COCOTB_TEST_MODULES=test_core_perf \
	    COCOTB_RESULTS_FILE=$(BUILD_DIR)/results_perf$(RPC_TAG).xml; rc=$$?; \
	  echo "core throughput (4 KiB messages, SHA2_ROUNDS_PER_CYCLE=$(SHA2_RPC)):"; \
	  cat $(BUILD_DIR)/core_perf$(RPC_TAG).txt 2>/dev/null || { echo "no figures measured"; rc=1; }; \
	  exit $$rc

# Masked Keccak figures (make MASKED=1 perf-masked): masked SHAKE256 and KMAC256 eclk per block
# against the option's target (<= 80), unmasked SHAKE256 in the masked build (<= 28).
.PHONY: perf-masked leak
perf-masked:
	@rm -f $(BUILD_DIR)/core_perf_masked.txt
	@$(MAKE) MASKED=1 COCOTB_TEST_MODULES=test_core_masked_perf \
	    COCOTB_RESULTS_FILE=$(BUILD_DIR)/results_perf_masked.xml; rc=$$?; \
	  echo "masked core throughput (4 KiB messages):"; \
	  cat $(BUILD_DIR)/core_perf_masked.txt 2>/dev/null || { echo "no figures measured"; rc=1; }; \
	  exit $$rc

# Fixed-versus-random leakage test of masked KMAC256 (doc/units/masking, Leakage test).
leak:
	@$(MAKE) MASKED=1 COCOTB_TEST_MODULES=test_core_leak \
	    COCOTB_RESULTS_FILE=$(BUILD_DIR)/results_leak.xml

# The leakage test's deliberate test bugs (leak_mutants.tsv), each on a copy of the tree: every one
# must make test_core_leak fail.
.PHONY: leak-mutants
leak-mutants:
	@python3 leak_mutants.py $(BUILD_DIR)/leak_mutants
