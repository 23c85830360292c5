# Unit tests of the context store hce_ctx_store (cocotb, Verilator, bound checkers on).
# CONFIG=dc: Datacenter-RoT parameters (4 cores, 64 contexts); CONFIG=sb: Secure-boot
# parameters (1 core, 4 contexts). make BUILD_DIR=<folder> CONFIG=<dc|sb>.
BUILD_DIR ?= $(abspath ../../../build/test/ctx)
ROOT := $(abspath ../../..)
# Technology file list; rtl/tech/asap7/sim.f runs the ASAP7 RAM wrappers on the macro models.
TECH_F ?= $(ROOT)/rtl/tech/tech.f
CONFIG ?= dc

ifeq ($(CONFIG),sb)
HCE_NUM_CORES := 1
HCE_NUM_CONTEXTS := 4
else
HCE_NUM_CORES := 4
HCE_NUM_CONTEXTS := 64
endif
export HCE_NUM_CORES HCE_NUM_CONTEXTS

SIM ?= verilator
TOPLEVEL_LANG ?= verilog
SIM_BUILD := $(BUILD_DIR)/sim_build_$(CONFIG)
COCOTB_RESULTS_FILE := $(BUILD_DIR)/results_$(CONFIG).xml
COCOTB_TOPLEVEL := hce_ctx_store
CTX_TESTS := test_ctx_basic,test_ctx_perf,test_ctx_random,test_ctx_ecc,test_ctx_scrub
CTX_TESTS := $(CTX_TESTS),test_ctx_inval,test_ctx_reset,test_ctx_early
COCOTB_TEST_MODULES ?= $(CTX_TESTS)
export PYTHONPATH := $(CURDIR):$(ROOT)/dv/model:$(PYTHONPATH)

VERILOG_SOURCES := $(ROOT)/lint/global.vlt $(ROOT)/lint/pkg.vlt $(ROOT)/lint/common.vlt
VERILOG_SOURCES += $(ROOT)/lint/ctx.vlt
COMPILE_ARGS += -F $(ROOT)/rtl/pkg/pkg.f -F $(TECH_F) -F $(ROOT)/rtl/common/common.f
COMPILE_ARGS += -F $(ROOT)/rtl/ctx/ctx.f -F $(ROOT)/dv/assert/assert.f
COMPILE_ARGS += $(ROOT)/dv/assert/hce_ctx_chk.sv $(ROOT)/dv/assert/hce_ctx_bind.sv
COMPILE_ARGS += -GNUM_CORES=$(HCE_NUM_CORES) -GNUM_CONTEXTS=$(HCE_NUM_CONTEXTS)
COMPILE_ARGS += --x-assign unique --x-initial unique
EXTRA_ARGS += --assert
# Every register and RAM word starts from a random value (fixed seed).
SIM_ARGS += +verilator+rand+reset+2 +verilator+seed+7

# Rebuild when any listed source changes (the -F lists are not seen by the simulator makefile).
flist = $(addprefix $(dir $(1)),$(shell cat $(1)))
FLISTS := rtl/pkg/pkg.f rtl/tech/tech.f rtl/common/common.f rtl/ctx/ctx.f dv/assert/assert.f
CUSTOM_COMPILE_DEPS := $(foreach f,$(FLISTS),$(call flist,$(ROOT)/$(f)))
CUSTOM_COMPILE_DEPS += $(wildcard $(ROOT)/dv/assert/*.sv)

# HCE_COVERAGE=1 (make coverage): line, branch and cover-point counts into $(BUILD_DIR).
ifeq ($(HCE_COVERAGE),1)
EXTRA_ARGS += --coverage-line --coverage-user
SIM_ARGS += +verilator+coverage+file+$(BUILD_DIR)/coverage.dat
endif

include $(shell cocotb-config --makefiles)/Makefile.sim
