# Unit test of the chain sequencer hce_cts_chain of one lane (cocotb + Verilator, assertions on,
# random initial state).
#   make                      default test set, lane 0 (TMPL_WORDS=8: SHA-2, SHA-3 and SHAKE
#                             chains; HMAC digests of up to 64 bytes)
#   make TMPL_WORDS=4         lane 1 buffer (SHA-224/256 only)
#   make COCOTB_TEST_FILTER=test_cts_chain_hmac   one test
#   make BUILD_DIR=...        put the simulator build and results elsewhere
# Default set: random jobs (SHA-256, SHA-512, SHAKE256 and the other algorithms), feedback at
# every offset and counter overlaps, step counts 1, 2 and 255 with counter wrap, the HMAC outer
# message, kills at random points; every pass descriptor and every message word checked
# against the contract model in chain_model.py with the feedback of hashlib / pycryptodome.

BUILD_DIR  ?= $(abspath ../../../build/test/cts_chain)
RTL_DIR    := $(abspath ../../../rtl)
DV_DIR     := $(abspath ../..)
TMPL_WORDS ?= 8

SIM             ?= verilator
TOPLEVEL_LANG   ?= verilog
COCOTB_TOPLEVEL := hce_cts_chain_tb_top
comma := ,
empty :=
space := $(empty) $(empty)
# With TMPL_WORDS below 8 every test limits itself to SHA-224/256 (HCE_TMPL_WORDS below).
DEFAULT_TESTS   := random offsets steps hmac kill latency
COCOTB_TEST_MODULES ?= $(subst $(space),$(comma),$(addprefix test_cts_chain_,$(DEFAULT_TESTS)))
SIM_BUILD       := $(BUILD_DIR)/sim_build_$(TMPL_WORDS)
COCOTB_RESULTS_FILE := $(BUILD_DIR)/results_$(TMPL_WORDS).xml

VERILOG_SOURCES := $(abspath hce_cts_chain_tb_top.sv)
VERILOG_SOURCES += $(addprefix $(DV_DIR)/assert/,hce_onehot_chk.sv hce_cts_chain_chk.sv \
                     hce_cts_chain_bind.sv)
COMPILE_ARGS += -F $(RTL_DIR)/pkg/pkg.f
COMPILE_ARGS += $(RTL_DIR)/cluster/hce_cluster_pkg.sv $(RTL_DIR)/cluster/hce_cts_chain.sv
COMPILE_ARGS += -GTMPL_WORDS=$(TMPL_WORDS)
COMPILE_ARGS += -Wno-fatal --x-assign unique --x-initial unique
EXTRA_ARGS   += --assert
SIM_ARGS     += +verilator+rand+reset+2 +verilator+seed+7
CUSTOM_COMPILE_DEPS := $(wildcard $(RTL_DIR)/pkg/*.sv $(RTL_DIR)/cluster/hce_cluster_pkg.sv \
                         $(RTL_DIR)/cluster/hce_cts_chain.sv $(DV_DIR)/assert/hce_cts_chain_*.sv)

export BUILD_DIR
export HCE_TMPL_WORDS := $(TMPL_WORDS)
export PYTHONPATH := $(abspath .):$(DV_DIR)/unit/core:$(DV_DIR)/model:$(PYTHONPATH)

# HCE_COVERAGE=1 (make coverage): line, branch and cover-point counts into $(BUILD_DIR).
ifeq ($(HCE_COVERAGE),1)
EXTRA_ARGS += --coverage-line --coverage-user
SIM_ARGS += +verilator+coverage+file+$(BUILD_DIR)/coverage.dat
endif

include $(shell cocotb-config --makefiles)/Makefile.sim
