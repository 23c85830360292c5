# Unit test of the entropy crossing of hce_cdc built with ENT_W = 32 and MASKED_KECCAK = 1 (no
# shipped configuration builds it): the aclk-side pairing of two 32-bit words into one 64-bit
# word (the first in bits 31:0), back-pressure through the 8-entry crossing FIFO, both resets
# under traffic, and the ERR_CAUSE_ENTROPY pulse crossing (cocotb, Verilator, the hce_cdc port
# checkers of dv/assert and the FIFO checkers bound).
# make BUILD_DIR=<folder>  runs every clock ratio; results in $(BUILD_DIR)/results.xml.
BUILD_DIR ?= $(abspath ../../../build/test/cdc_ent)
ROOT := $(abspath ../../..)

SIM ?= verilator
TOPLEVEL_LANG ?= verilog
SIM_BUILD := $(BUILD_DIR)/sim_build
COCOTB_RESULTS_FILE := $(BUILD_DIR)/results.xml
COCOTB_TOPLEVEL := hce_cdc
COCOTB_TEST_MODULES := test_cdc_ent
export PYTHONPATH := $(CURDIR):$(PYTHONPATH)

# Every protocol checker and bind file, as the top-level tests compile them (the binds of the
# units that hce_cdc does not instantiate elaborate nothing).
VERILOG_SOURCES := $(ROOT)/lint/common.vlt $(ROOT)/lint/top.vlt
VERILOG_SOURCES += $(sort $(wildcard $(ROOT)/dv/assert/*_chk.sv))
VERILOG_SOURCES += $(sort $(wildcard $(ROOT)/dv/assert/*_bind.sv))
COMPILE_ARGS += -F $(ROOT)/rtl/hce.f
COMPILE_ARGS += -GENT_W=32 -GMASKED_KECCAK=1 -GNUM_CORES=1 -GAXI_DATA_W=64 -Wno-fatal
EXTRA_ARGS += --assert

# HCE_COVERAGE=1 (make coverage): line, branch and cover-point counts into $(BUILD_DIR).
ifeq ($(HCE_COVERAGE),1)
EXTRA_ARGS += --coverage-line --coverage-user
SIM_ARGS += +verilator+coverage+file+$(BUILD_DIR)/coverage.dat
endif

include $(shell cocotb-config --makefiles)/Makefile.sim
