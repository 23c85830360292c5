# Unit tests of the small common cells (cocotb, Verilator, bound checkers on): sync FIFO, skid
# buffer, round-robin and weighted round-robin arbiters, credit counter, pulse, req/ack and reset
# synchronizers, scrub controller beside a SECDED RAM. make BUILD_DIR=<folder>; results in
# $(BUILD_DIR)/results.xml.
BUILD_DIR ?= $(abspath ../../../build/test/common_cells)
ROOT := $(abspath ../../..)

SIM ?= verilator
TOPLEVEL_LANG ?= verilog
SIM_BUILD := $(BUILD_DIR)/sim_build
COCOTB_RESULTS_FILE := $(BUILD_DIR)/results.xml
COCOTB_TOPLEVEL := hce_common_cells_tb
TEST_FILES := test_sync_fifo test_skid_buf test_rr_arb test_wrr_arb test_credit_cnt
TEST_FILES += test_pulse_sync test_req_ack_sync test_rst_sync test_scrub_ctl
comma := ,
empty :=
space := $(empty) $(empty)
COCOTB_TEST_MODULES := $(subst $(space),$(comma),$(strip $(TEST_FILES)))
export PYTHONPATH := $(CURDIR):$(PYTHONPATH)

VERILOG_SOURCES := $(ROOT)/lint/common.vlt $(CURDIR)/hce_common_cells_tb.sv
COMPILE_ARGS += -F $(ROOT)/rtl/pkg/pkg.f -F $(ROOT)/rtl/tech/tech.f -F $(ROOT)/rtl/common/common.f
COMPILE_ARGS += -F $(ROOT)/dv/assert/assert.f -Wno-fatal
EXTRA_ARGS += --assert

# Rebuild when any listed source changes (the -F lists are not seen by the simulator makefile).
flist = $(addprefix $(dir $(1)),$(shell cat $(1)))
FLISTS := rtl/pkg/pkg.f rtl/tech/tech.f rtl/common/common.f dv/assert/assert.f
CUSTOM_COMPILE_DEPS := $(foreach f,$(FLISTS),$(call flist,$(ROOT)/$(f)))

# HCE_COVERAGE=1 (make coverage): line, branch and cover-point counts into $(BUILD_DIR).
ifeq ($(HCE_COVERAGE),1)
EXTRA_ARGS += --coverage-line --coverage-user
SIM_ARGS += +verilator+coverage+file+$(BUILD_DIR)/coverage.dat
endif

include $(shell cocotb-config --makefiles)/Makefile.sim
