# Unit tests of the queue manager hce_qm (cocotb, Verilator, bound checkers on).
# CONFIG=dc: Datacenter-RoT parameters (8 queues, 128-bit AXI, window 16); CONFIG=sb:
# Secure-boot parameters (2 queues, 64-bit AXI, window 4, 4 contexts, 2 keys); CONFIG=dcv:
# Datacenter-RoT with the recomputation option (VERIFY=1, adds test_qm_verify).
BUILD_DIR ?= $(abspath ../../../build/test/qm)
ROOT := $(abspath ../../..)
CONFIG ?= dc

SIM ?= verilator
TOPLEVEL_LANG ?= verilog
SIM_BUILD := $(BUILD_DIR)/sim_build_$(CONFIG)
COCOTB_RESULTS_FILE := $(BUILD_DIR)/results_$(CONFIG).xml
COCOTB_TOPLEVEL := tb_hce_qm
QM_TESTS := test_qm_basic,test_qm_wrr,test_qm_prefetch,test_qm_cq_resv,test_qm_invalid
QM_TESTS := $(QM_TESTS),test_qm_bus_err,test_qm_ecc,test_qm_halt,test_qm_abort
QM_TESTS := $(QM_TESTS),test_qm_job_ids,test_qm_reset,test_qm_fence,test_qm_wrr_rounds
QM_TESTS := $(QM_TESTS),test_qm_halt_random,test_qm_disable,test_qm_reenable
ifeq ($(CONFIG),dcv)
QM_TESTS := $(QM_TESTS),test_qm_verify
endif
COCOTB_TEST_MODULES ?= $(QM_TESTS)
export PYTHONPATH := $(CURDIR):$(ROOT)/dv/model:$(PYTHONPATH)
export HCE_CONFIG := $(CONFIG)

VERILOG_SOURCES := $(ROOT)/lint/global.vlt $(ROOT)/lint/pkg.vlt $(ROOT)/lint/common.vlt
VERILOG_SOURCES += $(ROOT)/lint/qm.vlt $(ROOT)/lint/csr.vlt $(CURDIR)/tb_hce_qm.sv
COMPILE_ARGS += -F $(ROOT)/rtl/pkg/pkg.f -F $(ROOT)/rtl/tech/tech.f -F $(ROOT)/rtl/common/common.f
# The CSR block imports the inline stream package (its registers exist with INLINE_EN only).
COMPILE_ARGS += $(ROOT)/rtl/inline/hce_inline_pkg.sv
COMPILE_ARGS += -F $(ROOT)/rtl/qm/qm.f -F $(ROOT)/rtl/ras/ras.f -F $(ROOT)/rtl/csr/csr.f
COMPILE_ARGS += -F $(ROOT)/dv/assert/assert.f $(ROOT)/dv/assert/hce_axi4_mgr_chk.sv
COMPILE_ARGS += $(ROOT)/dv/assert/hce_axil_chk.sv $(ROOT)/dv/assert/hce_qm_bind.sv
ifeq ($(CONFIG),dcv)
COMPILE_ARGS += -GVERIFY=1
endif
ifeq ($(CONFIG),sb)
COMPILE_ARGS += -GNUM_QUEUES=2 -GAXI_DATA_W=64 -GDISPATCH_WINDOW=4 -GNUM_CONTEXTS=4 -GNUM_KEYS=2
endif
EXTRA_ARGS += --assert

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
