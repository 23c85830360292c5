# Unit tests of the key store hce_key_store (cocotb, Verilator, bound checkers on).
# CONFIG=dc: Datacenter-RoT parameters (4 cores, 16 keys); CONFIG=sb: Secure-boot parameters
# (1 core, 2 keys). make BUILD_DIR=<folder> CONFIG=<dc|sb>.
BUILD_DIR ?= $(abspath ../../../build/test/key)
ROOT := $(abspath ../../..)
# Technology file list; rtl/tech/asap7/sim.f runs the ASAP7 RAM wrappers on the macro models.
TECH_F ?= $(ROOT)/rtl/tech/tech.f
CONFIG ?= dc
comma := ,
# MASKED=1: the store with MASKED_KECCAK (MASKED_ONLY, key shares; its own build folder).
MASKED ?= 0
export HCE_MASKED := $(MASKED)

ifeq ($(CONFIG),sb)
HCE_NUM_CORES := 1
HCE_NUM_KEYS := 2
else
HCE_NUM_CORES := 4
HCE_NUM_KEYS := 16
endif
export HCE_NUM_CORES HCE_NUM_KEYS

SIM ?= verilator
TOPLEVEL_LANG ?= verilog
MSUF := $(if $(filter 1,$(MASKED)),_masked)
SIM_BUILD := $(BUILD_DIR)/sim_build_$(CONFIG)$(MSUF)
COCOTB_RESULTS_FILE := $(BUILD_DIR)/results_$(CONFIG)$(MSUF).xml
COCOTB_TOPLEVEL := hce_key_tb
KEY_TESTS := test_key_basic,test_key_zeroize,test_key_ecc,test_key_scrub,test_key_clusters
KEY_TESTS := $(KEY_TESTS),test_key_reset,test_key_perf,test_key_nonblock,test_key_masked
KEY_TESTS := $(KEY_TESTS)$(if $(filter 1,$(MASKED)),$(comma)test_key_shares)
COCOTB_TEST_MODULES ?= $(KEY_TESTS)
export PYTHONPATH := $(CURDIR):$(ROOT)/dv/model:$(PYTHONPATH)

VERILOG_SOURCES := $(ROOT)/lint/global.vlt $(ROOT)/lint/pkg.vlt $(ROOT)/lint/common.vlt
VERILOG_SOURCES += $(ROOT)/lint/key.vlt $(CURDIR)/hce_key_tb.sv
COMPILE_ARGS += -F $(ROOT)/rtl/pkg/pkg.f -F $(TECH_F) -F $(ROOT)/rtl/common/common.f
COMPILE_ARGS += -F $(ROOT)/rtl/key/key.f -F $(ROOT)/dv/assert/assert.f
# The store's PRNG of a masked build is the core's generator (listed in rtl/core/core.f).
COMPILE_ARGS += $(ROOT)/rtl/core/hce_prng.sv
COMPILE_ARGS += $(ROOT)/dv/assert/hce_key_chk.sv $(ROOT)/dv/assert/hce_key_bind.sv
COMPILE_ARGS += -GNUM_CORES=$(HCE_NUM_CORES) -GNUM_KEYS=$(HCE_NUM_KEYS) -GMASKED_KECCAK=$(MASKED)
COMPILE_ARGS += --x-assign unique --x-initial unique
EXTRA_ARGS += --assert
# Every register and RAM word starts from a random value (fixed seed).
SIM_ARGS += +verilator+rand+reset+2 +verilator+seed+11

# Rebuild when any listed source changes (the -F lists are not seen by the simulator makefile).
flist = $(addprefix $(dir $(1)),$(shell cat $(1)))
FLISTS := rtl/pkg/pkg.f rtl/tech/tech.f rtl/common/common.f rtl/key/key.f dv/assert/assert.f
CUSTOM_COMPILE_DEPS := $(foreach f,$(FLISTS),$(call flist,$(ROOT)/$(f)))
CUSTOM_COMPILE_DEPS += $(wildcard $(ROOT)/dv/assert/*.sv) $(ROOT)/rtl/core/hce_prng.sv

# HCE_COVERAGE=1 (make coverage): line, branch and cover-point counts into $(BUILD_DIR).
ifeq ($(HCE_COVERAGE),1)
EXTRA_ARGS += --coverage-line --coverage-user
SIM_ARGS += +verilator+coverage+file+$(BUILD_DIR)/coverage.dat
endif

include $(shell cocotb-config --makefiles)/Makefile.sim
