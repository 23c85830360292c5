# Unit tests of the verify compare channel hce_vfy_cmp (cocotb, Verilator, assertions on, the
# bound checker hce_vfy_cmp_chk on every cycle, every register from a random initial value).
#   make              all tests of the compare channel (TB=cmp)
#   make TB=arb       the output arbiter with compare channels (VERIFY = 1, four cores)
# Tests:
#   test_vfy_cmp_directed  a matched digest and a matched long XOF output; a data mismatch at
#                          the first, a middle and the last DATA word; nbytes, burst_end and
#                          word-kind mismatches; bytes above nbytes and a spill header's core
#                          field ignored; a non-OK STATUS of either run; the time-out
#   test_vfy_cmp_random    400 jobs back to back, random lengths, bursts, gaps, output
#                          back-pressure and corruptions of either run: output words, final
#                          STATUS word and kills checked against the model of the rules
#   test_vfy_arb_random    (TB=arb) 300 verified and unverified jobs placed on free lanes of
#                          four stand-in clusters (two lanes each, bursts, holds, kills):
#                          unverified words unchanged, verified ends as the model, no
#                          interleaved bursts, no deadlock
BUILD_DIR ?= $(abspath ../../../build/test/vfy_cmp)
ROOT := $(abspath ../../..)

SIM ?= verilator
TOPLEVEL_LANG ?= verilog
TB ?= cmp
SIM_BUILD := $(BUILD_DIR)/sim_build_$(TB)
COCOTB_RESULTS_FILE := $(BUILD_DIR)/results_$(TB).xml
ifeq ($(TB),arb)
COCOTB_TOPLEVEL := hce_out_arb
VFY_TESTS := test_vfy_arb_random
else
COCOTB_TOPLEVEL := hce_vfy_cmp
VFY_TESTS := test_vfy_cmp_directed test_vfy_cmp_random
endif
comma := ,
COCOTB_TEST_MODULES ?= $(subst $(eval) ,$(comma),$(strip $(VFY_TESTS)))
export PYTHONPATH := $(CURDIR):$(PYTHONPATH)

VERILOG_SOURCES := $(ROOT)/lint/global.vlt $(ROOT)/lint/pkg.vlt
VERILOG_SOURCES += $(ROOT)/rtl/pkg/hce_pkg.sv $(ROOT)/rtl/disp/hce_disp_pkg.sv
VERILOG_SOURCES += $(ROOT)/rtl/disp/hce_vfy_cmp.sv
ifeq ($(TB),arb)
VERILOG_SOURCES += $(ROOT)/rtl/common/hce_rr_arb.sv $(ROOT)/rtl/disp/hce_vfy_route.sv
VERILOG_SOURCES += $(ROOT)/rtl/disp/hce_out_arb.sv
VERILOG_SOURCES += $(ROOT)/dv/assert/hce_onehot_chk.sv $(ROOT)/dv/assert/hce_vfy_route_chk.sv
VERILOG_SOURCES += $(ROOT)/dv/assert/hce_vfy_route_bind.sv
COMPILE_ARGS += -GVERIFY=1 -GNUM_CORES=4
endif
VERILOG_SOURCES += $(ROOT)/dv/assert/hce_hs_chk.sv $(ROOT)/dv/assert/hce_vfy_cmp_chk.sv
VERILOG_SOURCES += $(ROOT)/dv/assert/hce_vfy_cmp_bind.sv
COMPILE_ARGS += -Wno-fatal --x-assign unique --x-initial unique
EXTRA_ARGS += --assert
SIM_ARGS += +verilator+rand+reset+2 +verilator+seed+11
CUSTOM_COMPILE_DEPS := $(wildcard $(ROOT)/rtl/pkg/*.sv $(ROOT)/rtl/disp/hce_disp_pkg.sv \
                         $(ROOT)/rtl/disp/hce_vfy_*.sv $(ROOT)/rtl/disp/hce_out_arb.sv \
                         $(ROOT)/dv/assert/hce_vfy_*.sv)

# HCE_COVERAGE=1 (make coverage): line, branch and cover-point counts into $(BUILD_DIR).
ifeq ($(HCE_COVERAGE),1)
EXTRA_ARGS += --coverage-line --coverage-user
SIM_ARGS += +verilator+coverage+file+$(BUILD_DIR)/coverage.dat
endif

include $(shell cocotb-config --makefiles)/Makefile.sim
