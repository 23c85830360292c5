# Unit tests of the engine registers hce_eng_regs with the engine RAS event collector
# hce_ras_evt_arb (cocotb, Verilator, assertions on). CONFIG=dc: 4 cores; CONFIG=sb: 1 core.
# make BUILD_DIR=<folder> CONFIG=<dc|sb>. The common-cell bind file is not compiled: the
# bench loses events at full source FIFOs on purpose, which the bound FIFO input checker
# (a stalled offer must be held) would flag; the top-level simulations keep it, so there no
# event may be lost.
BUILD_DIR ?= $(abspath ../../../build/test/eng_regs)
ROOT := $(abspath ../../..)
CONFIG ?= dc

ifeq ($(CONFIG),sb)
HCE_NUM_CORES := 1
else
HCE_NUM_CORES := 4
endif
export HCE_NUM_CORES
export HCE_CONFIG := $(CONFIG)

SIM ?= verilator
TOPLEVEL_LANG ?= verilog
SIM_BUILD := $(BUILD_DIR)/sim_build_$(CONFIG)
COCOTB_RESULTS_FILE := $(BUILD_DIR)/results_$(CONFIG).xml
COCOTB_TOPLEVEL := hce_eng_regs_tb
ENG_TESTS := test_eng_ras_dropped,test_eng_jobs,test_eng_cg,test_eng_ro
# CONFIG=dcv: 4 cores with the recomputation option (VERIFY=1), and its fault registers.
ifeq ($(CONFIG),dcv)
ENG_TESTS := $(ENG_TESTS),test_eng_vfy_fault
COMPILE_ARGS += -GVERIFY=1
endif
COCOTB_TEST_MODULES ?= $(ENG_TESTS)
export PYTHONPATH := $(CURDIR):$(PYTHONPATH)

VERILOG_SOURCES := $(ROOT)/lint/global.vlt $(ROOT)/lint/pkg.vlt $(ROOT)/lint/common.vlt
VERILOG_SOURCES += $(CURDIR)/hce_eng_regs_tb.sv
# The test plan's UC4_RAS_DROPPED cover points (make coverage).
VERILOG_SOURCES += $(ROOT)/dv/assert/hce_cov_regs_chk.sv $(ROOT)/dv/assert/hce_cov_regs_bind.sv
COMPILE_ARGS += -F $(ROOT)/rtl/pkg/pkg.f -F $(ROOT)/rtl/tech/tech.f -F $(ROOT)/rtl/common/common.f
COMPILE_ARGS += $(ROOT)/rtl/disp/hce_disp_pkg.sv $(ROOT)/rtl/disp/hce_ras_evt_arb.sv
COMPILE_ARGS += $(ROOT)/rtl/disp/hce_eng_regs.sv
COMPILE_ARGS += -GNUM_CORES=$(HCE_NUM_CORES) -Wno-fatal
COMPILE_ARGS += --x-assign unique --x-initial unique
EXTRA_ARGS += --assert
# Every register starts from a random value (fixed seed).
SIM_ARGS += +verilator+rand+reset+2 +verilator+seed+5

flist = $(addprefix $(dir $(1)),$(shell cat $(1)))
FLISTS := rtl/pkg/pkg.f rtl/tech/tech.f rtl/common/common.f
CUSTOM_COMPILE_DEPS := $(foreach f,$(FLISTS),$(call flist,$(ROOT)/$(f)))
CUSTOM_COMPILE_DEPS += $(ROOT)/rtl/disp/hce_eng_regs.sv $(ROOT)/rtl/disp/hce_ras_evt_arb.sv

# HCE_COVERAGE=1 (make coverage): line, branch and cover-point counts into $(BUILD_DIR).
ifeq ($(HCE_COVERAGE),1)
EXTRA_ARGS += --coverage-line --coverage-user
SIM_ARGS += +verilator+coverage+file+$(BUILD_DIR)/coverage.dat
endif

include $(shell cocotb-config --makefiles)/Makefile.sim
