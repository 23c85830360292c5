# Unit test of the cluster's save/restore engine hce_cluster_ctx (cocotb + Verilator,
# assertions on, random initial state), against the behavioural context store of the cluster
# bench and a core model on the save/restore port.
#   make                      default test set: sr_mid (midstate restores of CHAIN and TREE
#                             jobs), sr_key (key slot and generation of MAC session contexts)
#   make BUILD_DIR=...        put the simulator build and results elsewhere
# Save and restore of every session kind through the whole cluster are in dv/unit/cluster.

BUILD_DIR ?= $(abspath ../../../build/test/cluster_ctx)
RTL_DIR   := $(abspath ../../../rtl)
DV_DIR    := $(abspath ../..)

SIM             ?= verilator
TOPLEVEL_LANG   ?= verilog
COCOTB_TOPLEVEL := hce_cluster_ctx_tb_top
COCOTB_TEST_MODULES ?= test_sr_mid,test_sr_key,test_sr_hold
SIM_BUILD       := $(BUILD_DIR)/sim_build
COCOTB_RESULTS_FILE := $(BUILD_DIR)/results.xml

VERILOG_SOURCES := $(abspath hce_cluster_ctx_tb_top.sv)
COMPILE_ARGS += -F $(RTL_DIR)/pkg/pkg.f -F $(RTL_DIR)/tech/tech.f -F $(RTL_DIR)/common/common.f
COMPILE_ARGS += $(RTL_DIR)/core/hce_core_pkg.sv $(RTL_DIR)/cluster/hce_cluster_pkg.sv
COMPILE_ARGS += $(RTL_DIR)/cluster/hce_cluster_ctx.sv
COMPILE_ARGS += -F $(DV_DIR)/assert/assert.f
COMPILE_ARGS += -Wno-fatal --x-assign unique --x-initial unique
EXTRA_ARGS   += --assert
SIM_ARGS     += +verilator+rand+reset+2 +verilator+seed+7
CUSTOM_COMPILE_DEPS := $(wildcard $(RTL_DIR)/pkg/*.sv $(RTL_DIR)/common/*.sv \
                         $(RTL_DIR)/cluster/hce_cluster_pkg.sv \
                         $(RTL_DIR)/cluster/hce_cluster_ctx.sv)

export BUILD_DIR
# The context store model and the cycle loop are the cluster and core benches' own.
SR_PYTHONPATH := $(abspath .):$(DV_DIR)/unit/cluster:$(DV_DIR)/unit/core:$(DV_DIR)/model
export PYTHONPATH := $(SR_PYTHONPATH):$(PYTHONPATH)

# HCE_COVERAGE=1 (make coverage): line, branch and cover-point counts into $(BUILD_DIR).
ifeq ($(HCE_COVERAGE),1)
EXTRA_ARGS += --coverage-line --coverage-user
SIM_ARGS += +verilator+coverage+file+$(BUILD_DIR)/coverage.dat
endif

include $(shell cocotb-config --makefiles)/Makefile.sim
