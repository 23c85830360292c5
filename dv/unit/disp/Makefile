# Unit tests of the dispatcher hce_dispatcher with the output arbiter and stand-in clusters
# (cocotb, Verilator, hce_disp_chk on every cycle).
#   make              all tests, Datacenter-RoT parameters (4 cores, 8 queues, window 16)
#   make CONFIG=sb    Secure-boot parameters (1 core, 2 queues, window 4)
#   make CONFIG=dcv   Datacenter-RoT with the recomputation option (VERIFY=1): every test,
#                     and test_disp_verify
# Tests:
#   test_disp_random    random SHA-224/256, SHA-512 and SHA3 jobs on every queue, random lane
#                       ends with ST_OK, ST_RETRY on first attempts and other statuses,
#                       session parts on contexts, queue aborts and context invalidations:
#                       one final STATUS word per job, SQ start order per queue, one job at a
#                       time per context, retried jobs offered again with retry set and one
#                       retry event each (first attempt's core, detail lane), pairing and
#                       residency hits seen
#   test_disp_residency session parts on one context: each later part goes to the lane that
#                       holds the context with ctx_resident set; an invalidation or a job on
#                       the lane drops it
#   test_disp_retry_abort a job whose queue is aborted while its ST_RETRY word is on its way
#                       ends ST_ABORTED after one attempt, with one retry event
#   test_disp_res_inval an invalidation (or a cleared slot valid bit) between a save and its
#                       ST_OK word leaves no residency for the next part
#   test_disp_res_lag   an invalidation after the residency record was written, its report
#                       lagging the cleared valid bit or arriving with the next part: no
#                       residency for that part
#   test_disp_ctx_readers CHAIN/TREE readers of one slot run together, a writer waits
#                       for them and younger readers for it; TREE owns its core
#   test_disp_starve    a SHA-512 job launched into a stream of SHA-256 jobs that keeps every
#                       core paired gets a core long before the stream ends (pair hold)
#   test_disp_verify    (CONFIG=dcv) verified jobs among unverified ones, DYNAMIC and RESERVED
#                       stamps: primary and copy on two cores, copy only on the reserved core
#                       under RESERVED and nothing else there, the copy's take VFY_LAG cycles
#                       after the primary's, no residency, one final STATUS word per job from
#                       the compare channel (an error or ST_RETRY of a run ends the job with it,
#                       ST_RETRY places both runs again), queue aborts reach both runs
#   test_disp_vfy_starve (CONFIG=dcv) a verified SHA-512 job in a stream of unverified ones
#                       that leaves at most one core idle at a time starts long before the
#                       stream ends (verified-job hold)
BUILD_DIR ?= $(abspath ../../../build/test/disp)
ROOT := $(abspath ../../..)
CONFIG ?= dc

SIM ?= verilator
TOPLEVEL_LANG ?= verilog
SIM_BUILD := $(BUILD_DIR)/sim_build_$(CONFIG)
COCOTB_RESULTS_FILE := $(BUILD_DIR)/results_$(CONFIG).xml
COCOTB_TOPLEVEL := tb_hce_disp
DISP_TESTS := test_disp_random test_disp_residency test_disp_starve test_disp_retry_abort
DISP_TESTS += test_disp_res_inval test_disp_ctx_readers test_disp_res_lag
ifeq ($(CONFIG),dcv)
DISP_TESTS += test_disp_verify test_disp_vfy_starve
endif
COCOTB_TEST_MODULES ?= $(subst $(eval) ,$(comma),$(strip $(DISP_TESTS)))
comma := ,
export PYTHONPATH := $(CURDIR):$(ROOT)/dv/model:$(PYTHONPATH)
export HCE_CONFIG := $(CONFIG)

VERILOG_SOURCES := $(ROOT)/lint/global.vlt $(ROOT)/lint/pkg.vlt $(ROOT)/lint/common.vlt
VERILOG_SOURCES += $(CURDIR)/tb_hce_disp.sv
COMPILE_ARGS += -F $(ROOT)/rtl/pkg/pkg.f -F $(ROOT)/rtl/tech/tech.f -F $(ROOT)/rtl/common/common.f
COMPILE_ARGS += -F $(ROOT)/rtl/disp/disp.f
COMPILE_ARGS += -F $(ROOT)/dv/assert/assert.f $(ROOT)/dv/assert/hce_disp_chk.sv
COMPILE_ARGS += $(ROOT)/dv/assert/hce_disp_win_chk.sv $(ROOT)/dv/assert/hce_disp_win_bind.sv
COMPILE_ARGS += $(ROOT)/dv/assert/hce_vfy_cmp_chk.sv $(ROOT)/dv/assert/hce_vfy_cmp_bind.sv
COMPILE_ARGS += $(ROOT)/dv/assert/hce_vfy_route_chk.sv $(ROOT)/dv/assert/hce_vfy_route_bind.sv
COMPILE_ARGS += -Wno-fatal
ifeq ($(CONFIG),dcv)
COMPILE_ARGS += -GVERIFY=1
endif
ifeq ($(CONFIG),sb)
COMPILE_ARGS += -GNUM_CORES=1 -GNUM_QUEUES=2 -GDISPATCH_WINDOW=4
endif
EXTRA_ARGS += --assert

flist = $(addprefix $(dir $(1)),$(shell cat $(1)))
FLISTS := rtl/pkg/pkg.f rtl/tech/tech.f rtl/common/common.f rtl/disp/disp.f dv/assert/assert.f
CUSTOM_COMPILE_DEPS := $(foreach f,$(FLISTS),$(call flist,$(ROOT)/$(f)))
CUSTOM_COMPILE_DEPS += $(wildcard $(ROOT)/dv/assert/*.sv)

# HCE_COVERAGE=1 (make coverage): line, branch and cover-point counts into $(BUILD_DIR).
ifeq ($(HCE_COVERAGE),1)
EXTRA_ARGS += --coverage-line --coverage-user
SIM_ARGS += +verilator+coverage+file+$(BUILD_DIR)/coverage.dat
endif

include $(shell cocotb-config --makefiles)/Makefile.sim
