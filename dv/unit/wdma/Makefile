# Unit tests of the write path (write DMA, completion writer, AXI port mux) and of the mux's
# read routing (cocotb, Verilator, assertions on). Runs the Datacenter-RoT configuration
# (128-bit, 8 outstanding writes, 8 queues, window 16) and the Secure-boot one (64-bit,
# 2 outstanding writes, 2 queues, window 4); CONFIG=main or CONFIG=small runs one.
BUILD_DIR ?= $(abspath ../../../build/test/wdma)
ROOT := $(abspath ../../..)

ifndef CONFIG

.PHONY: all
all:
	$(MAKE) CONFIG=main
	$(MAKE) CONFIG=small

else

ifeq ($(CONFIG),small)
HCE_AXI_DATA_W := 64
HCE_WR_OUTSTANDING := 2
HCE_NUM_QUEUES := 2
HCE_DISPATCH_WINDOW := 4
else
HCE_AXI_DATA_W := 128
HCE_WR_OUTSTANDING := 8
HCE_NUM_QUEUES := 8
HCE_DISPATCH_WINDOW := 16
endif
export HCE_AXI_DATA_W HCE_WR_OUTSTANDING HCE_NUM_QUEUES HCE_DISPATCH_WINDOW

SIM ?= verilator
TOPLEVEL_LANG ?= verilog
SIM_BUILD := $(BUILD_DIR)/$(CONFIG)/sim_build
COCOTB_RESULTS_FILE := $(BUILD_DIR)/$(CONFIG)/results.xml
COCOTB_TOPLEVEL := hce_wdma_tb
WDMA_TESTS := test_wdma_random,test_wdma_write_err,test_wdma_rec_err,test_wdma_outstanding
WDMA_TESTS := $(WDMA_TESTS),test_axi_mux_read,test_wdma_queue_disable,test_wdma_retry
WDMA_TESTS := $(WDMA_TESTS),test_wdma_cpl_rate,test_axi_guard,test_wdma_spill
COCOTB_TEST_MODULES ?= $(WDMA_TESTS)
export PYTHONPATH := $(CURDIR):$(PYTHONPATH)

VERILOG_SOURCES := $(ROOT)/lint/global.vlt $(ROOT)/lint/pkg.vlt $(ROOT)/lint/common.vlt
VERILOG_SOURCES += $(ROOT)/lint/dma.vlt $(CURDIR)/hce_wdma_tb.sv
COMPILE_ARGS += -F $(ROOT)/rtl/pkg/pkg.f -F $(ROOT)/rtl/tech/tech.f -F $(ROOT)/rtl/common/common.f
COMPILE_ARGS += -F $(ROOT)/rtl/dma/dma.f -F $(ROOT)/dv/assert/assert.f
COMPILE_ARGS += $(ROOT)/dv/assert/hce_axi4_mgr_chk.sv $(ROOT)/dv/assert/hce_dma_bind.sv
COMPILE_ARGS += $(ROOT)/dv/assert/hce_cplw_chk.sv $(ROOT)/dv/assert/hce_cplw_bind.sv
COMPILE_ARGS += -GAXI_DATA_W=$(HCE_AXI_DATA_W) -GWR_OUTSTANDING=$(HCE_WR_OUTSTANDING)
COMPILE_ARGS += -GNUM_QUEUES=$(HCE_NUM_QUEUES) -GDISPATCH_WINDOW=$(HCE_DISPATCH_WINDOW)
COMPILE_ARGS += -Wno-fatal --x-assign unique --x-initial unique
EXTRA_ARGS += --assert
# Every register starts from a random value (fixed seed).
SIM_ARGS += +verilator+rand+reset+2 +verilator+seed+11
# Rebuild when any design or checker file changes (the -F lists are not tracked otherwise).
CUSTOM_COMPILE_DEPS += $(wildcard $(ROOT)/rtl/*/*.sv $(ROOT)/rtl/*/*.f $(ROOT)/dv/assert/*.sv)
CUSTOM_COMPILE_DEPS += $(wildcard $(ROOT)/lint/*.vlt)

# HCE_COVERAGE=1 (make coverage): line, branch and cover-point counts into $(BUILD_DIR).
ifeq ($(HCE_COVERAGE),1)
EXTRA_ARGS += --coverage-line --coverage-user
SIM_ARGS += +verilator+coverage+file+$(BUILD_DIR)/coverage.dat
endif

include $(shell cocotb-config --makefiles)/Makefile.sim

endif
