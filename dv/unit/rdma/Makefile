# Unit tests of the read DMA (cocotb, Verilator, assertions on). Runs the Datacenter-RoT
# configuration (128-bit, 16 outstanding, 4 KiB buffer, 4 cores) and the Secure-boot one
# (64-bit, 2 outstanding, 512-byte buffer, 1 core); CONFIG=main or CONFIG=small runs one.
BUILD_DIR ?= $(abspath ../../../build/test/rdma)
ROOT := $(abspath ../../..)

ifndef CONFIG

.PHONY: all
all:
	$(MAKE) CONFIG=main
	$(MAKE) CONFIG=small

else

ifeq ($(CONFIG),small)
HCE_AXI_DATA_W := 64
HCE_RD_OUTSTANDING := 2
HCE_RD_BUF_BYTES := 512
HCE_NUM_CORES := 1
else
HCE_AXI_DATA_W := 128
HCE_RD_OUTSTANDING := 16
HCE_RD_BUF_BYTES := 4096
HCE_NUM_CORES := 4
endif
export HCE_AXI_DATA_W HCE_RD_OUTSTANDING HCE_RD_BUF_BYTES HCE_NUM_CORES

SIM ?= verilator
TOPLEVEL_LANG ?= verilog
SIM_BUILD := $(BUILD_DIR)/$(CONFIG)/sim_build
COCOTB_RESULTS_FILE := $(BUILD_DIR)/$(CONFIG)/results.xml
COCOTB_TOPLEVEL := hce_rdma_tb
RDMA_TESTS := test_rdma_random,test_rdma_bus_err,test_rdma_ecc,test_rdma_hol,test_rdma_throughput
RDMA_TESTS := $(RDMA_TESTS),test_rdma_issue_fair,test_rdma_scrub,test_rdma_spill
RDMA_TESTS := $(RDMA_TESTS),test_rdma_spill_deep
COCOTB_TEST_MODULES ?= $(RDMA_TESTS)
export PYTHONPATH := $(CURDIR):$(ROOT)/dv/model:$(PYTHONPATH)

VERILOG_SOURCES := $(ROOT)/lint/global.vlt $(ROOT)/lint/pkg.vlt $(ROOT)/lint/common.vlt
VERILOG_SOURCES += $(ROOT)/lint/dma.vlt $(CURDIR)/hce_rdma_tb.sv
COMPILE_ARGS += -F $(ROOT)/rtl/pkg/pkg.f -F $(ROOT)/rtl/tech/tech.f -F $(ROOT)/rtl/common/common.f
COMPILE_ARGS += -F $(ROOT)/rtl/dma/dma.f -F $(ROOT)/dv/assert/assert.f
COMPILE_ARGS += $(ROOT)/dv/assert/hce_axi4_mgr_chk.sv $(ROOT)/dv/assert/hce_dma_bind.sv
COMPILE_ARGS += -GAXI_DATA_W=$(HCE_AXI_DATA_W) -GRD_OUTSTANDING=$(HCE_RD_OUTSTANDING)
COMPILE_ARGS += -GRD_BUF_BYTES=$(HCE_RD_BUF_BYTES) -GNUM_CORES=$(HCE_NUM_CORES)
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
