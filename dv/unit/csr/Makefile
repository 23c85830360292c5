# Unit tests of the CSR block hce_csr (cocotb with cocotbext-axi AxiLiteMaster, Verilator,
# bound checkers on). CONFIG=dc: Datacenter-RoT parameters; CONFIG=sb: Secure-boot parameters.
BUILD_DIR ?= $(abspath ../../../build/test/csr)
ROOT := $(abspath ../../..)
CONFIG ?= dc

SIM ?= verilator
TOPLEVEL_LANG ?= verilog
SIM_BUILD := $(BUILD_DIR)/sim_build_$(CONFIG)
COCOTB_RESULTS_FILE := $(BUILD_DIR)/results_$(CONFIG).xml
COCOTB_TOPLEVEL := tb_hce_csr
CSR_TESTS := test_csr_reset,test_csr_rw,test_csr_b2b,test_csr_irq,test_csr_errlog
CSR_TESTS := $(CSR_TESTS),test_csr_ras,test_csr_key,test_csr_fwd,test_csr_qm_if
CSR_TESTS := $(CSR_TESTS),test_csr_doorbell,test_csr_rasrec,test_csr_coal,test_csr_ereset
export PYTHONPATH := $(CURDIR):$(PYTHONPATH)
export HCE_CONFIG := $(CONFIG)

VERILOG_SOURCES := $(ROOT)/lint/global.vlt $(ROOT)/lint/pkg.vlt $(ROOT)/lint/common.vlt
VERILOG_SOURCES += $(ROOT)/lint/qm.vlt $(ROOT)/lint/csr.vlt $(CURDIR)/tb_hce_csr.sv
COMPILE_ARGS += -F $(ROOT)/rtl/pkg/pkg.f -F $(ROOT)/rtl/tech/tech.f -F $(ROOT)/rtl/common/common.f
COMPILE_ARGS += $(ROOT)/rtl/inline/hce_inline_pkg.sv
COMPILE_ARGS += -F $(ROOT)/rtl/qm/qm.f -F $(ROOT)/rtl/ras/ras.f -F $(ROOT)/rtl/csr/csr.f
COMPILE_ARGS += -F $(ROOT)/dv/assert/assert.f $(ROOT)/dv/assert/hce_axi4_mgr_chk.sv
COMPILE_ARGS += $(ROOT)/dv/assert/hce_axil_chk.sv $(ROOT)/dv/assert/hce_qm_bind.sv
ifeq ($(CONFIG),dcv)
COMPILE_ARGS += -GVERIFY=1
CSR_TESTS := $(CSR_TESTS),test_csr_verify
endif
ifeq ($(CONFIG),sb)
COMPILE_ARGS += -GNUM_QUEUES=2 -GNUM_CORES=1 -GNUM_CONTEXTS=4 -GNUM_KEYS=2 -GAXI_DATA_W=64
COMPILE_ARGS += -GRD_OUTSTANDING=2 -GRD_BUF_BYTES=512 -GWR_OUTSTANDING=2 -GDISPATCH_WINDOW=4
endif
EXTRA_ARGS += --assert
COCOTB_TEST_MODULES ?= $(CSR_TESTS)

# Rebuild when any listed source changes (the -F lists are not seen by the simulator makefile).
flist = $(addprefix $(dir $(1)),$(shell cat $(1)))
FLISTS := rtl/pkg/pkg.f rtl/tech/tech.f rtl/common/common.f rtl/qm/qm.f rtl/ras/ras.f
FLISTS += rtl/csr/csr.f dv/assert/assert.f
CUSTOM_COMPILE_DEPS := $(foreach f,$(FLISTS),$(call flist,$(ROOT)/$(f)))
CUSTOM_COMPILE_DEPS += $(wildcard $(ROOT)/dv/assert/*.sv)

# HCE_COVERAGE=1 (make coverage): line, branch and cover-point counts into $(BUILD_DIR).
ifeq ($(HCE_COVERAGE),1)
EXTRA_ARGS += --coverage-line --coverage-user
SIM_ARGS += +verilator+coverage+file+$(BUILD_DIR)/coverage.dat
endif

include $(shell cocotb-config --makefiles)/Makefile.sim
