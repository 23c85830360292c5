# Unit test of hce_ecc_ram_2p and hce_ecc_ram_1p (cocotb, Verilator, bound checkers on).
# make BUILD_DIR=<folder>  runs both wrappers at DATA_W 64, 128 and 39, one build each.
BUILD_DIR ?= $(abspath ../../../build/test/secded)
ROOT := $(abspath ../../..)
# Technology file list; rtl/tech/asap7/sim.f runs the ASAP7 RAM wrappers on the macro models.
TECH_F ?= $(ROOT)/rtl/tech/tech.f
CONFIGS := 2p_64 2p_128 2p_39 1p_64 1p_128 1p_39

ifndef CFG

.PHONY: all $(CONFIGS)
all: $(CONFIGS)
$(CONFIGS):
	$(MAKE) CFG=$@ BUILD_DIR=$(BUILD_DIR)

else

RAM_PORTS := $(word 1,$(subst _, ,$(CFG)))
RAM_DATA_W := $(word 2,$(subst _, ,$(CFG)))
RAM_DEPTH ?= 32
export RAM_PORTS RAM_DATA_W RAM_DEPTH

SIM ?= verilator
TOPLEVEL_LANG ?= verilog
SIM_BUILD := $(BUILD_DIR)/$(CFG)/sim_build
COCOTB_RESULTS_FILE := $(BUILD_DIR)/$(CFG)/results.xml
COCOTB_TOPLEVEL := hce_ecc_ram_$(RAM_PORTS)
COCOTB_TEST_MODULES := test_secded
export PYTHONPATH := $(CURDIR):$(PYTHONPATH)

VERILOG_SOURCES := $(ROOT)/lint/common.vlt
COMPILE_ARGS += -F $(ROOT)/rtl/pkg/pkg.f -F $(TECH_F) -F $(ROOT)/rtl/common/common.f
COMPILE_ARGS += -F $(ROOT)/dv/assert/assert.f
COMPILE_ARGS += -GDATA_W=$(RAM_DATA_W) -GDEPTH=$(RAM_DEPTH) -Wno-fatal
EXTRA_ARGS += --assert

# HCE_COVERAGE=1 (make coverage): line, branch and cover-point counts into $(BUILD_DIR).
ifeq ($(HCE_COVERAGE),1)
EXTRA_ARGS += --coverage-line --coverage-user
SIM_ARGS += +verilator+coverage+file+$(BUILD_DIR)/coverage.dat
endif

include $(shell cocotb-config --makefiles)/Makefile.sim

endif
