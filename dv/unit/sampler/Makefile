# Unit test of the rejection sampler alone (cocotb + Verilator, bound checker on, random initial
# state): every coefficient compared with the SAMPLE model (dv/model/hce_sample_model.py) and,
# for the standards' parameter sets, with SampleNTT of FIPS 203 and RejNTTPoly and
# RejBoundedPoly of FIPS 204 as written there, on hashlib's SHAKE.
#   make                                     default test set
#   make COCOTB_TEST_FILTER=test_standards   one test
#   make BUILD_DIR=...                       put the simulator build and results elsewhere
# Default set (test_sampler_*.py, one test each): standards, edges (every g with w and q at their edges, N ending
# mid-word and at a block end), backpressure, kill, throughput, coverage of the kept counts.
BUILD_DIR ?= $(abspath ../../../build/test/sampler)
ROOT := $(abspath ../../..)

SIM ?= verilator
TOPLEVEL_LANG ?= verilog
SIM_BUILD := $(BUILD_DIR)/sim_build
COCOTB_RESULTS_FILE := $(BUILD_DIR)/results.xml
COCOTB_TOPLEVEL := hce_sampler
DEFAULT_TESTS := standards edges backpressure kill throughput cover_kept_counts
comma := ,
empty :=
space := $(empty) $(empty)
COCOTB_TEST_MODULES ?= $(subst $(space),$(comma),$(addprefix test_sampler_,$(DEFAULT_TESTS)))
export PYTHONPATH := $(CURDIR):$(ROOT)/dv/model:$(PYTHONPATH)

VERILOG_SOURCES := $(ROOT)/lint/cluster.vlt $(ROOT)/dv/assert/hce_sampler_chk.sv
VERILOG_SOURCES += $(ROOT)/dv/assert/hce_sampler_bind.sv
COMPILE_ARGS += -F $(ROOT)/rtl/pkg/pkg.f -F $(ROOT)/rtl/tech/tech.f -F $(ROOT)/rtl/common/common.f
COMPILE_ARGS += -F $(ROOT)/rtl/core/core.f -F $(ROOT)/rtl/cluster/cluster.f
COMPILE_ARGS += -Wno-fatal --x-assign unique --x-initial unique
EXTRA_ARGS   += --assert --coverage-user
SIM_ARGS     += +verilator+rand+reset+2 +verilator+seed+7
SIM_ARGS     += +verilator+coverage+file+$(BUILD_DIR)/coverage.dat
CUSTOM_COMPILE_DEPS := $(wildcard $(ROOT)/rtl/cluster/hce_sampler*.sv $(ROOT)/rtl/pkg/*.sv \
                         $(ROOT)/dv/assert/hce_sampler_*.sv)

# HCE_COVERAGE=1 (make coverage): line and branch counts too, into the same coverage.dat.
ifeq ($(HCE_COVERAGE),1)
EXTRA_ARGS += --coverage-line
endif

include $(shell cocotb-config --makefiles)/Makefile.sim
