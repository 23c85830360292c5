# Unit test of the padding unit alone (cocotb + Verilator, assertions on, random initial
# state): every padded byte stream compared with the framing of the specifications, written in
# Python (pad_frames.py), and its digest, by the reference model's compression functions, with
# hashlib, hmac and pycryptodome.
#   make                                  default test set
#   make COCOTB_TEST_FILTER=test_pad_kmac one test
#   make BUILD_DIR=...                    put the simulator build and results elsewhere
#   make RTL_COV=1 BUILD_DIR=...          also line, branch and toggle coverage (separate build
#                                         folder): coverage.dat and verilator_coverage's
#                                         annotation (annotate/) in BUILD_DIR
# Default set:
#   sha2     SHA-2 framing on both lanes, lengths near block and length-field boundaries,
#            dual-lane pairs
#   keccak   SHA-3, SHAKE and cSHAKE (random N and S, plain SHAKE suffix), lengths near rate
#            boundaries
#   hmac     HMAC ipad and opad blocks for the six SHA-2 functions, keys of 0..64 bytes, both
#            lanes; whole HMAC (inner then outer pass) against hmac
#   kmac     KMAC128/256: S of 0..300 bytes, keys 0..64, messages 0..2 blocks with every length
#            within 9 bytes of a rate boundary, L of 0, 8, 256 and 2^35; KMAC sessions
#   rebase   restore of a base count, passes with rebase starts (CHAIN and TREE passes)
#   session  non-final and resumed parts on one lane, with and without restore writes
#   flush    flushes at random points, then clean jobs
#   count_carry  restored SHA-384/512 sessions whose byte count crosses a multiple of 2^64: the
#            carry into the count's high word reaches the 128-bit length field

BUILD_DIR ?= $(abspath ../../../build/test/pad)
RTL_DIR   := $(abspath ../../../rtl)
DV_DIR    := $(abspath ../..)

comma := ,
empty :=
space := $(empty) $(empty)

SIM             ?= verilator
TOPLEVEL_LANG   ?= verilog
COCOTB_TOPLEVEL := hce_pad_tb_top
DEFAULT_TESTS   := sha2 keccak hmac kmac rebase session flush count_carry
COCOTB_TEST_MODULES ?= $(subst $(space),$(comma),$(addprefix test_pad_,$(DEFAULT_TESTS)))
SIM_BUILD       := $(BUILD_DIR)/sim_build
COCOTB_RESULTS_FILE := $(BUILD_DIR)/results.xml

# Bound checker of the unit (USE_BINDS=0 leaves it out).
USE_BINDS ?= 1
ifeq ($(USE_BINDS),1)
BIND_FILES := $(wildcard $(DV_DIR)/assert/hce_pad_bind.sv)
CHECKER_FILES := $(if $(BIND_FILES),$(wildcard $(DV_DIR)/assert/hce_pad_chk.sv))
endif

VERILOG_SOURCES := $(CHECKER_FILES) $(abspath hce_pad_tb_top.sv) $(BIND_FILES)
COMPILE_ARGS += -F $(RTL_DIR)/pkg/pkg.f
COMPILE_ARGS += -F $(RTL_DIR)/tech/tech.f
COMPILE_ARGS += -F $(RTL_DIR)/common/common.f
COMPILE_ARGS += -F $(RTL_DIR)/core/core.f
COMPILE_ARGS += -F $(RTL_DIR)/cluster/cluster.f
COMPILE_ARGS += -Wno-fatal --x-assign unique --x-initial unique
EXTRA_ARGS   += --assert
SIM_ARGS     += +verilator+rand+reset+2 +verilator+seed+5
RTL_COV ?= 0
ifeq ($(RTL_COV),1)
EXTRA_ARGS += --coverage-line --coverage-toggle
SIM_ARGS   += +verilator+coverage+file+$(BUILD_DIR)/coverage.dat
endif
CUSTOM_COMPILE_DEPS := $(wildcard $(RTL_DIR)/pkg/*.sv $(RTL_DIR)/core/hce_core_pkg.sv \
                         $(RTL_DIR)/cluster/*.sv $(RTL_DIR)/*/*.f $(DV_DIR)/assert/hce_pad_*.sv)

export BUILD_DIR
export PYTHONPATH := $(abspath .):$(abspath ../core):$(DV_DIR)/model:$(PYTHONPATH)

.DEFAULT_GOAL := all
.PHONY: all
all: sim
ifeq ($(RTL_COV),1)
	rm -rf $(BUILD_DIR)/annotate
	verilator_coverage --annotate $(BUILD_DIR)/annotate $(BUILD_DIR)/coverage.dat
endif

# HCE_COVERAGE=1 (make coverage): line, branch and cover-point counts into $(BUILD_DIR).
ifeq ($(HCE_COVERAGE),1)
EXTRA_ARGS += --coverage-line --coverage-user
SIM_ARGS += +verilator+coverage+file+$(BUILD_DIR)/coverage.dat
endif

include $(shell cocotb-config --makefiles)/Makefile.sim
