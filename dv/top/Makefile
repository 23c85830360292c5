# Top-level tests of Abacus-HCE: pyuvm on cocotb, Verilator, assertions on.
#   make                       default test set on Datacenter-RoT
#   make CFG=secure_boot       default test set on Secure-boot
#   make TESTCASE=test_smoke   one test module (or a space-separated list)
#   make SEED=7                Verilator seed for the random initial state of every register
#   make TEST_SEED=9           replace every test's fixed stimulus seed (extra random runs)
# Needs the Python environment with cocotb, pyuvm, cocotbext-axi and pycryptodome active
# (cocotb-config on PATH). Results: $(BUILD_DIR)/results_$(CFG).xml; measured figures are
# appended to $(BUILD_DIR)/top_perf.txt.

BUILD_DIR ?= $(abspath ../../build/test/top)
CFG ?= datacenter_rot
SEED ?= 1

RTL_DIR ?= $(abspath ../../rtl)
ASSERT_DIR := $(abspath ../assert)
MODEL_DIR := $(abspath ../model)

DEFAULT_TESTS := test_smoke test_bulk_all_queues test_unaligned test_bus_errors \
                 test_desc_invalid test_fence test_reset_under_traffic test_latency \
                 test_read_util
TESTS := $(if $(TESTCASE),$(TESTCASE),$(DEFAULT_TESTS))
# A test module holds one test; the module list selects the tests, so cocotb's own name
# filter is not used.
override TESTCASE :=

empty :=
space := $(empty) $(empty)
comma := ,

SIM ?= verilator
TOPLEVEL_LANG := verilog
COCOTB_TOPLEVEL := hce_top
COCOTB_TEST_MODULES := $(subst $(space),$(comma),$(strip $(TESTS)))
COCOTB_HDL_TIMEUNIT := 1ns
COCOTB_HDL_TIMEPRECISION := 1ps
SIM_BUILD := $(BUILD_DIR)/sim_build_$(CFG)
COCOTB_RESULTS_FILE := $(BUILD_DIR)/results_$(CFG).xml

# Every protocol checker of dv/assert and every bind file (units and hce_top_bind.sv).
ASSERT_ARGS := $(sort $(wildcard $(ASSERT_DIR)/hce_*_chk.sv)) \
               $(sort $(wildcard $(ASSERT_DIR)/hce_*_bind.sv))

VERILOG_SOURCES := $(filter %.sv,$(ASSERT_ARGS))
COMPILE_ARGS += -F $(RTL_DIR)/hce.f -F $(RTL_DIR)/cfg/$(CFG).f $(filter-out %.sv,$(ASSERT_ARGS))
COMPILE_ARGS += --assert -Wno-fatal --x-assign unique --x-initial unique
COMPILE_ARGS += -CFLAGS -O1
COCOTB_PLUSARGS += +verilator+rand+reset+2 +verilator+seed+$(SEED)
CUSTOM_COMPILE_DEPS := $(shell find $(RTL_DIR) $(ASSERT_DIR) -name '*.sv' -o -name '*.f' \
                         2>/dev/null)

export PYTHONPATH := $(CURDIR):$(MODEL_DIR):$(PYTHONPATH)
export HCE_CFG := $(CFG)
export HCE_TEST_SEED := $(TEST_SEED)
export HCE_PERF_FILE := $(BUILD_DIR)/top_perf.txt

include $(shell cocotb-config --makefiles)/Makefile.sim

$(SIM_BUILD): | $(BUILD_DIR)
$(BUILD_DIR):
	mkdir -p $@

.PHONY: test
test: sim
