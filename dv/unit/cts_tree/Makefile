# Unit tests of the tree sequencer hce_cts_tree (cocotb, Verilator, bound checkers on), with
# Python models of the lane's sequencer, the core and the write DMA around it.
#   make                  default set (TB=tree): hce_cts_tree alone, with models of the lane's
#                         sequencer, the core and the write DMA: sizes, algs, spill, ecc,
#                         kill, perf
#   make TB=seq           hce_seq and hce_cts_tree together (hce_cts_tree_tb_top), with a
#                         read-DMA model: test_tree_seq
#   make TB=dual          hce_cts_tree_dual (two tree contexts of one core, TREE_JOBS = 2)
#                         through hce_cts_tree_dual_tb_top, one bench per context:
#                         test_tree_dual
#   make both             tree and seq
#   make COCOTB_TEST_MODULES=test_tree_spill   one test
# The 4,096-leaf SHA-256 tree runs once (test_tree_perf), with the core latency model of
# tree_env.py; it prints the eclk-per-node figure.
BUILD_DIR ?= $(abspath ../../../build/test/cts_tree)
ROOT := $(abspath ../../..)
CORE_ID ?= 0
TB ?= tree

SIM ?= verilator
TOPLEVEL_LANG ?= verilog
SIM_BUILD := $(BUILD_DIR)/sim_build_$(TB)_c$(CORE_ID)
COCOTB_RESULTS_FILE := $(BUILD_DIR)/results_$(TB)_c$(CORE_ID).xml
TREE_RTL := hce_cluster_pkg.sv hce_cts_tree_stack.sv hce_cts_tree_msg.sv hce_cts_tree_out.sv \
            hce_cts_tree_rd.sv hce_cts_tree_ctl.sv hce_cts_tree.sv
ifeq ($(TB),dual)
COCOTB_TOPLEVEL := hce_cts_tree_dual_tb_top
TREE_RTL := $(TREE_RTL) hce_cts_tree_dual.sv
TB_TOP := $(CURDIR)/hce_cts_tree_dual_tb_top.sv
TB_TOP += $(ROOT)/dv/assert/hce_cts_tree_dual_chk.sv $(ROOT)/dv/assert/hce_cts_tree_dual_bind.sv
TREE_TESTS := test_tree_dual,test_tree_dual_evt
else ifeq ($(TB),seq)
COCOTB_TOPLEVEL := hce_cts_tree_tb_top
TREE_RTL := hce_cluster_pkg.sv hce_seq.sv $(filter-out hce_cluster_pkg.sv,$(TREE_RTL))
TB_TOP := $(CURDIR)/hce_cts_tree_tb_top.sv
TREE_TESTS := test_tree_seq
else
COCOTB_TOPLEVEL := hce_cts_tree
TB_TOP :=
TREE_TESTS := test_tree_sizes,test_tree_algs,test_tree_spill,test_tree_ecc,test_tree_kill
TREE_TESTS := $(TREE_TESTS),test_tree_random,test_tree_perf,test_tree_spill_wrap
TREE_TESTS := $(TREE_TESTS),test_tree_kill_spill,test_tree_limit_wide,test_tree_start_kill
endif
COCOTB_TEST_MODULES ?= $(TREE_TESTS)
export PYTHONPATH := $(CURDIR):$(ROOT)/dv/model:$(ROOT)/dv/unit/core:$(PYTHONPATH)
export BUILD_DIR

VERILOG_SOURCES := $(ROOT)/lint/global.vlt $(ROOT)/lint/pkg.vlt $(ROOT)/lint/common.vlt
VERILOG_SOURCES += $(ROOT)/lint/tree.vlt
COMPILE_ARGS += -F $(ROOT)/rtl/pkg/pkg.f -F $(ROOT)/rtl/tech/tech.f -F $(ROOT)/rtl/common/common.f
COMPILE_ARGS += $(addprefix $(ROOT)/rtl/cluster/,$(TREE_RTL)) -F $(ROOT)/dv/assert/assert.f
COMPILE_ARGS += $(ROOT)/dv/assert/hce_cts_tree_chk.sv $(ROOT)/dv/assert/hce_cts_tree_bind.sv
COMPILE_ARGS += $(TB_TOP)
COMPILE_ARGS += -GCORE_ID=$(CORE_ID)
COMPILE_ARGS += --x-assign unique --x-initial unique
EXTRA_ARGS += --assert
# Every register and RAM word starts from a random value (fixed seed).
SIM_ARGS += +verilator+rand+reset+2 +verilator+seed+5

flist = $(addprefix $(dir $(1)),$(shell cat $(1)))
FLISTS := rtl/pkg/pkg.f rtl/tech/tech.f rtl/common/common.f dv/assert/assert.f
CUSTOM_COMPILE_DEPS := $(foreach f,$(FLISTS),$(call flist,$(ROOT)/$(f)))
CUSTOM_COMPILE_DEPS += $(addprefix $(ROOT)/rtl/cluster/,$(TREE_RTL)) $(TB_TOP)
CUSTOM_COMPILE_DEPS += $(wildcard $(ROOT)/dv/assert/*.sv)

# HCE_COVERAGE=1 (make coverage): line, branch and cover-point counts into $(BUILD_DIR).
ifeq ($(HCE_COVERAGE),1)
EXTRA_ARGS += --coverage-line --coverage-user
SIM_ARGS += +verilator+coverage+file+$(BUILD_DIR)/coverage.dat
endif

include $(shell cocotb-config --makefiles)/Makefile.sim

.PHONY: both
both:
	$(MAKE) TB=tree
	$(MAKE) TB=seq
