# Unit test of hce_async_fifo (cocotb, Verilator, bound checkers on).
# make BUILD_DIR=<folder>  runs every clock ratio; results in $(BUILD_DIR)/results.xml.
BUILD_DIR ?= $(abspath ../../../build/test/async_fifo)
ROOT := $(abspath ../../..)

SIM ?= verilator
TOPLEVEL_LANG ?= verilog
SIM_BUILD := $(BUILD_DIR)/sim_build
COCOTB_RESULTS_FILE := $(BUILD_DIR)/results.xml
COCOTB_TOPLEVEL := hce_async_fifo
COCOTB_TEST_MODULES := test_async_fifo
export PYTHONPATH := $(CURDIR):$(PYTHONPATH)

FIFO_WIDTH ?= 16
FIFO_DEPTH ?= 8
export FIFO_WIDTH FIFO_DEPTH

VERILOG_SOURCES := $(ROOT)/lint/common.vlt
COMPILE_ARGS += -F $(ROOT)/rtl/pkg/pkg.f -F $(ROOT)/rtl/tech/tech.f -F $(ROOT)/rtl/common/common.f
COMPILE_ARGS += -F $(ROOT)/dv/assert/assert.f
COMPILE_ARGS += $(ROOT)/dv/assert/hce_async_fifo_chk.sv $(ROOT)/dv/assert/hce_async_fifo_bind.sv
COMPILE_ARGS += -GWIDTH=$(FIFO_WIDTH) -GDEPTH=$(FIFO_DEPTH) -Wno-fatal
EXTRA_ARGS += --assert

# HCE_COVERAGE=1 (make coverage): line, branch and cover-point counts into $(BUILD_DIR).
ifeq ($(HCE_COVERAGE),1)
EXTRA_ARGS += --coverage-line --coverage-user
SIM_ARGS += +verilator+coverage+file+$(BUILD_DIR)/coverage.dat
endif

include $(shell cocotb-config --makefiles)/Makefile.sim
