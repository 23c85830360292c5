# Unit tests of the AXI4-Stream inline unit hce_inline (cocotb, Verilator, assertions on, the
# AXI4-Stream checker bound on both stream ports). The bench stands in for the engine: it takes
# the job offers, issues the read commands, hashes the read streams with hashlib and returns the
# digest and STATUS words; the scoreboard checks the output stream against the input.
#   make               CONFIG=dc: 128-bit, 32 KiB buffer, 16 packets, 4 cores
#   make CONFIG=small  128-bit, 4 KiB buffer, 4 packets, 1 core (full-buffer and too-long cases)
#   make CONFIG=w64    64-bit (the Secure-boot width), 4 KiB buffer, 8 packets, 1 core
# Tests (one file each):
#   test_inline_random  random packets 0..8 KiB on random TIDs (APPEND, RECORD, disabled and
#                       unknown profiles, SHA-2, SHA-3, SHAKE with lengths), random TKEEP null
#                       bytes, random back-pressure on both streams and on the read streams
#   test_inline_too_long packets past their maximum and past the buffer, both modes
#   test_inline_ecc     single-bit (corrected, counted) and double-bit (poison, DATA_ECC, no
#                       digest) injection into the packet buffer; scrubbing on
#   test_inline_flush   flush with packets queued and one leaving, then traffic again
#   test_inline_abort   engine-only reset with jobs in flight: APPEND packets leave ABORTED
#   test_inline_ereset_held packets whose first beat waits inside, or is held on the port,
#                       through an engine-only reset or a profile change: classified at the
#                       port's take; the port closed while INL_CTRL.enable is 0
#   test_inline_profile key errors from the engine, a profile disabled with packets in flight, a
#                       halted bound queue
#   test_inline_perf    unit figures (INFO): input rate of back-to-back 4 KiB APPEND packets and
#                       the unit's share of a 64-byte packet's latency, engine answering at once
#   test_inline_pkt_count the packet count (INL_STATUS [15:8]) against the packets in and out,
#                       read with the output held, over several wraps of the table's pointers
BUILD_DIR ?= $(abspath ../../../build/test/inline)
ROOT := $(abspath ../../..)
CONFIG ?= dc

SIM ?= verilator
TOPLEVEL_LANG ?= verilog
SIM_BUILD := $(BUILD_DIR)/sim_build_$(CONFIG)
COCOTB_RESULTS_FILE := $(BUILD_DIR)/results_$(CONFIG).xml
COCOTB_TOPLEVEL := hce_inline
INL_TESTS := test_inline_random test_inline_too_long test_inline_ecc test_inline_flush
INL_TESTS += test_inline_abort test_inline_ereset_held test_inline_profile test_inline_perf
INL_TESTS += test_inline_pkt_count
comma := ,
COCOTB_TEST_MODULES ?= $(subst $(eval) ,$(comma),$(strip $(INL_TESTS)))
export PYTHONPATH := $(CURDIR):$(ROOT)/dv/model:$(PYTHONPATH)
export HCE_CONFIG := $(CONFIG)

VERILOG_SOURCES := $(ROOT)/lint/global.vlt $(ROOT)/lint/pkg.vlt $(ROOT)/lint/common.vlt
VERILOG_SOURCES += $(ROOT)/lint/inline.vlt
COMPILE_ARGS += -F $(ROOT)/rtl/pkg/pkg.f -F $(ROOT)/rtl/tech/tech.f -F $(ROOT)/rtl/common/common.f
COMPILE_ARGS += -F $(ROOT)/rtl/inline/inline.f
COMPILE_ARGS += -F $(ROOT)/dv/assert/assert.f $(ROOT)/dv/assert/hce_axis_chk.sv
COMPILE_ARGS += $(ROOT)/dv/assert/hce_inline_chk.sv $(ROOT)/dv/assert/hce_inline_bind.sv
COMPILE_ARGS += -Wno-fatal --x-assign unique --x-initial unique
ifeq ($(CONFIG),small)
COMPILE_ARGS += -GINLINE_BUF_BYTES=4096 -GINLINE_PKTS=4 -GNUM_CORES=1
endif
ifeq ($(CONFIG),w64)
COMPILE_ARGS += -GAXI_DATA_W=64 -GINLINE_BUF_BYTES=4096 -GINLINE_PKTS=8 -GNUM_CORES=1
endif
EXTRA_ARGS += --assert
# Every register starts from a random value (fixed seed).
SIM_ARGS += +verilator+rand+reset+2 +verilator+seed+7

flist = $(addprefix $(dir $(1)),$(shell cat $(1)))
FLISTS := rtl/pkg/pkg.f rtl/tech/tech.f rtl/common/common.f rtl/inline/inline.f dv/assert/assert.f
CUSTOM_COMPILE_DEPS := $(foreach f,$(FLISTS),$(call flist,$(ROOT)/$(f)))
CUSTOM_COMPILE_DEPS += $(wildcard $(ROOT)/dv/assert/*.sv) $(wildcard $(ROOT)/lint/*.vlt)

# HCE_COVERAGE=1 (make coverage): line, branch and cover-point counts into $(BUILD_DIR).
ifeq ($(HCE_COVERAGE),1)
EXTRA_ARGS += --coverage-line --coverage-user
SIM_ARGS += +verilator+coverage+file+$(BUILD_DIR)/coverage.dat
endif

include $(shell cocotb-config --makefiles)/Makefile.sim
