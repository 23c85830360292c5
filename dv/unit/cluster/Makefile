# Unit test of one core cluster (cocotb + Verilator), AXI_DATA_W = 128 (default) or 64.
#   make                      default test set, 128-bit read data
#   make AXI_DATA_W=64        the same with 64-bit read data
#   make CORE_ID=3            another core position (read-command stream = {CORE_ID, lane})
#   make both                 both widths
#   make sweep                long length sweep (every boundary up to 8 KiB, all modes)
#   make COCOTB_TEST_FILTER=test_cluster_dual   one test

BUILD_DIR  ?= $(abspath ../../../build/test/cluster)
AXI_DATA_W ?= 128
CORE_ID    ?= 0
RTL_DIR    := $(abspath ../../../rtl)
DV_DIR     := $(abspath ../..)

SIM             ?= verilator
TOPLEVEL_LANG   ?= verilog
COCOTB_TOPLEVEL := hce_cluster_tb_top
COCOTB_TEST_MODULES ?= test_cluster_modes,test_cluster_xof,test_cluster_dual,test_cluster_abort,test_cluster_poison,test_cluster_reset,test_cluster_unsupported,test_cluster_parity,test_cluster_perf,test_cluster_chaos,test_cluster_long
SIM_BUILD       := $(BUILD_DIR)/sim_build_w$(AXI_DATA_W)_c$(CORE_ID)
COCOTB_RESULTS_FILE := $(BUILD_DIR)/results_w$(AXI_DATA_W)_c$(CORE_ID).xml

# Bound checkers written by the designers, when present (USE_BINDS=0 leaves them out).
USE_BINDS ?= 1
ifeq ($(USE_BINDS),1)
BIND_FILES := $(wildcard $(DV_DIR)/assert/hce_cluster_bind.sv $(DV_DIR)/assert/hce_core_bind.sv)
CHECKER_FILES := $(if $(BIND_FILES),$(wildcard $(addprefix $(DV_DIR)/assert/, \
                   hce_hs_chk.sv hce_onehot_chk.sv hce_core_chk.sv hce_cluster_chk.sv)))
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
COMPILE_ARGS += -Wno-fatal --x-assign unique --x-initial unique
EXTRA_ARGS   += --assert
SIM_ARGS     += +verilator+rand+reset+2 +verilator+seed+11
CUSTOM_COMPILE_DEPS := $(wildcard $(RTL_DIR)/pkg/*.sv $(RTL_DIR)/tech/*.sv $(RTL_DIR)/common/*.sv \
                         $(RTL_DIR)/core/*.sv $(RTL_DIR)/cluster/*.sv $(RTL_DIR)/*/*.f \
                         $(DV_DIR)/assert/*.sv $(dir $(CORE_F))*.sv $(dir $(CLUSTER_F))*.sv)

export BUILD_DIR
export HCE_CORE_ID := $(CORE_ID)
export PYTHONPATH := $(abspath .):$(abspath ../core):$(DV_DIR)/model:$(PYTHONPATH)

.DEFAULT_GOAL := sim

include $(shell cocotb-config --makefiles)/Makefile.sim

.PHONY: both sweep
both:
	$(MAKE) AXI_DATA_W=128
	$(MAKE) AXI_DATA_W=64

sweep:
	$(MAKE) COCOTB_TEST_MODULES=test_cluster_sweep
