# Abacus-HCE build: lint, test, elab (per-landing CI), synth (top-level synthesis report),
# synth-core, synth-pad and synth-qm (unit synthesis reports).
# Every target writes only under $(BUILD). A missing tool or report fails the target.

BUILD    ?= $(CURDIR)/build
JOBS     ?= $(shell nproc)
CFGS     := datacenter_rot secure_boot
# Configuration options linted and elaborated beside the shipped configurations.
CFGS     += datacenter_rot_2r
RTL_F    := rtl/hce.f
WAIVERS  := $(sort $(wildcard lint/*.vlt))
SV_RTL   := $(shell find rtl -name '*.sv' | sort)
SV_DV    := $(shell find dv -name '*.sv' | sort)
# Every protocol checker and bind file, compiled with hce_top as the top-level tests do.
SV_CHK   := $(sort $(wildcard dv/assert/hce_*_chk.sv)) $(sort $(wildcard dv/assert/hce_*_bind.sv))
# Modules linted on their own with default parameters (each file holds one module).
LINT_MODS := $(filter-out hce_pkg hce_ecc_pkg,$(basename $(notdir $(SV_RTL))))

# Test suites: dv/unit/<dir> for unit tests (<dir>.<value> runs it with the unit Makefile's
# configuration variable VAR_<dir> set to <value>), top-<cfg> for the top-level environment,
# model for the reference-model self-check, sw for the driver's host test. Each suite leaves at
# least one results*.xml under $(BUILD)/test/<suite>/.
UNIT_TESTS := async_fifo common_cells core pad \
              secded.2p_64 secded.2p_128 secded.2p_39 secded.1p_64 secded.1p_128 secded.1p_39 \
              cluster.128 cluster.64 qm.dc qm.sb csr.dc csr.sb \
              rdma.main rdma.small wdma.main wdma.small ctx.dc ctx.sb key.dc key.sb \
              disp.dc disp.sb cts_chain.21 cts_chain.8 cluster_ctx cts_tree.tree cts_tree.seq
VAR_secded  := CFG
VAR_cluster := AXI_DATA_W
VAR_qm      := CONFIG
VAR_csr     := CONFIG
VAR_rdma    := CONFIG
VAR_wdma    := CONFIG
VAR_ctx     := CONFIG
VAR_key     := CONFIG
VAR_disp    := CONFIG
VAR_cts_chain := TMPL_WORDS
VAR_cts_tree := TB
TOP_TESTS  := top-datacenter_rot top-secure_boot
suite_dir   = $(firstword $(subst ., ,$(1)))
suite_val   = $(word 2,$(subst ., ,$(1)))
suite_arg   = $(if $(call suite_val,$(1)),$(VAR_$(call suite_dir,$(1)))=$(call suite_val,$(1)))
# Suites with the option of two SHA-2 rounds per cycle: the core and cluster unit benches
# (ARGS_<suite> replaces the suite's variable) and a Datacenter-RoT top-level suite that runs
# the SHA-2 paths' tests (TOP_ARGS_<cfg> names them).
UNIT_TESTS += core.r2 cluster.r2
ARGS_core.r2 := SHA2_RPC=2
ARGS_cluster.r2 := SHA2_RPC=2
TOP_TESTS  += top-datacenter_rot_2r
TOP_ARGS_datacenter_rot_2r := TESTCASE="test_smoke test_bulk_all_queues test_disp_pairing \
  test_pair_perf test_parity_retry test_hmac test_chain test_tree test_sessions \
  test_mac_sessions test_chain_perf test_csr_periphery"
SUITES     := model sw $(UNIT_TESTS) $(TOP_TESTS)

VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
VERIBLE   ?= verible-verilog-format
VERIBLE_LINT ?= verible-verilog-lint

.PHONY: all ci lint lint-verilator lint-slang lint-format lint-sw test elab synth synth-core \
        synth-pad synth-qm synth-disp synth-key formal \
        clean \
        $(addprefix test-,$(SUITES))

all: ci
ci: lint test elab

# ------------------------------------------------------------------------------------------------
# lint: Verilator -Wall and slang on each shipped configuration and on every module alone,
# Verible's format check on every SystemVerilog file.
# ------------------------------------------------------------------------------------------------
lint: lint-verilator lint-slang lint-format lint-sw

lint-verilator:
	@mkdir -p $(BUILD)/lint
	@set -e; for cfg in $(CFGS); do \
	  echo "verilator -Wall hce_top ($$cfg)"; \
	  $(VERILATOR) --lint-only -Wall --top-module hce_top $(WAIVERS) -F $(RTL_F) \
	    -F rtl/cfg/$$cfg.f --assert $(SV_CHK); \
	done
	@set -e; for m in $(LINT_MODS); do \
	  $(VERILATOR) --lint-only -Wall --top-module $$m $(WAIVERS) -F $(RTL_F) \
	    || { echo "lint failed: $$m"; exit 1; }; \
	done; echo "verilator -Wall: $(words $(LINT_MODS)) modules clean"

lint-slang:
	@set -e; for cfg in $(CFGS); do \
	  echo "slang hce_top ($$cfg)"; \
	  $(SLANG) -q --top hce_top -F $(RTL_F) -F rtl/cfg/$$cfg.f; \
	done

# --verify with --inplace checks several files and rewrites none.
lint-format:
	@$(VERIBLE) --flagfile=lint/verible.flags --verify --inplace $(SV_RTL) $(SV_DV) \
	  && echo "verible format: $(words $(SV_RTL) $(SV_DV)) files clean"
	@$(VERIBLE_LINT) --ruleset=none --rules="line-length=length:100" $(SV_RTL) $(SV_DV) \
	  && echo "verible line length: 100 columns or fewer"

SW_CC := gcc -std=c11 -Wall -Wextra -Werror -O2 -Isw/include

lint-sw:
	@$(SW_CC) -fsyntax-only sw/hce_drv.c sw/test/test_hce_drv.c && echo "gcc -Wall -Wextra: sw clean"

# ------------------------------------------------------------------------------------------------
# test: every suite on fixed seeds with assertions on; the summary fails on any unlisted failure.
# ------------------------------------------------------------------------------------------------
test:
	@mkdir -p $(BUILD)/test
	-@$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix test-,$(SUITES))
	@python3 dv/tools/summarize.py $(BUILD) $(SUITES)

test-model:
	@rm -rf $(BUILD)/test/model && mkdir -p $(BUILD)/test/model
	-@python3 -m pytest -q -p no:cacheprovider dv/model \
	  --junitxml=$(BUILD)/test/model/results.xml > $(BUILD)/test/model.log 2>&1

# The driver's host test against a fake register file; it also checks the headers against hce_pkg.
test-sw:
	@rm -rf $(BUILD)/test/sw && mkdir -p $(BUILD)/test/sw
	-@{ $(SW_CC) sw/hce_drv.c sw/test/test_hce_drv.c -o $(BUILD)/test/sw/test_hce_drv && \
	    $(BUILD)/test/sw/test_hce_drv rtl/pkg/hce_pkg.sv; } > $(BUILD)/test/sw.log 2>&1; \
	  rc=$$?; printf '<testsuite><testcase name="test_hce_drv">%s</testcase></testsuite>\n' \
	  "$$([ $$rc -eq 0 ] || echo '<failure/>')" > $(BUILD)/test/sw/results.xml

$(addprefix test-,$(UNIT_TESTS)): test-%:
	@rm -rf $(BUILD)/test/$* && mkdir -p $(BUILD)/test/$*
	-@$(MAKE) --no-print-directory -C dv/unit/$(call suite_dir,$*) BUILD_DIR=$(BUILD)/test/$* \
	  $(if $(ARGS_$*),$(ARGS_$*),$(call suite_arg,$*)) > $(BUILD)/test/$*.log 2>&1

$(addprefix test-,$(TOP_TESTS)): test-top-%:
	@rm -rf $(BUILD)/test/top-$* && mkdir -p $(BUILD)/test/top-$*
	-@$(MAKE) --no-print-directory -C dv/top CFG=$* BUILD_DIR=$(BUILD)/test/top-$* $(TOP_ARGS_$*) \
	  > $(BUILD)/test/top-$*.log 2>&1

# ------------------------------------------------------------------------------------------------
# elab: Yosys reads the whole design per configuration; fails on a latch, a combinational loop,
# an undriven or a multiply driven net.
# ------------------------------------------------------------------------------------------------
elab:
	@mkdir -p $(BUILD)/elab
	@set -e; for cfg in $(CFGS); do \
	  echo "yosys elab hce_top ($$cfg)"; \
	  $(YOSYS) -q -l $(BUILD)/elab/$$cfg.log -p "read_slang --top hce_top -F $(RTL_F) \
	    -F rtl/cfg/$$cfg.f; hierarchy -check -top hce_top; proc; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr; flatten; opt_clean; \
	    check -assert" > /dev/null || { echo "elab failed ($$cfg): $(BUILD)/elab/$$cfg.log"; \
	    exit 1; }; \
	done; echo "elab: $(words $(CFGS)) configurations clean"

# ------------------------------------------------------------------------------------------------
# synth: the whole hce_top (Datacenter-RoT) synthesized for ASAP7 and timed at aclk 500 MHz and
# eclk 400 MHz (slow corner); RAM wrappers as macros, each unit kept as its own module.
# synth-core: one core cluster synthesized for ASAP7 and timed at eclk 400 MHz (slow corner).
# ------------------------------------------------------------------------------------------------
synth:
	@BUILD_DIR=$(BUILD)/synth/hce_top bash syn/synth_unit.sh hce_top \
	  rtl/hce.f,rtl/cfg/datacenter_rot.f top

# SHA2_RPC=2: the cluster with two SHA-2 rounds per cycle (its own build folder).
SHA2_RPC ?= 1
SYN_CORE_DIR := $(BUILD)/synth/hce_cluster$(if $(filter 2,$(SHA2_RPC)),_r2)
synth-core:
	@mkdir -p $(SYN_CORE_DIR)
	@echo "-GSHA2_ROUNDS_PER_CYCLE=$(SHA2_RPC)" > $(SYN_CORE_DIR)/rpc.f
	@BUILD_DIR=$(SYN_CORE_DIR) bash syn/synth_unit.sh hce_cluster \
	  rtl/core/core.f,rtl/cluster/cluster.f,$(SYN_CORE_DIR)/rpc.f eclk

# synth-pad: the padding unit alone synthesized for ASAP7 and timed at eclk 400 MHz (slow
# corner), its key port included (hce_cluster ties it off until the key store is attached).
synth-pad:
	@BUILD_DIR=$(BUILD)/synth/hce_pad bash syn/synth_unit.sh hce_pad \
	  rtl/core/core.f,rtl/cluster/cluster.f eclk

# synth-qm: the queue manager synthesized for ASAP7 and timed at aclk 500 MHz (slow corner).
synth-qm:
	@BUILD_DIR=$(BUILD)/synth/hce_qm bash syn/synth_unit.sh hce_qm rtl/qm/qm.f aclk

# synth-disp: the dispatcher synthesized for ASAP7 and timed at eclk 400 MHz (slow corner).
synth-disp:
	@BUILD_DIR=$(BUILD)/synth/hce_dispatcher bash syn/synth_unit.sh hce_dispatcher \
	  rtl/disp/disp.f eclk

# synth-key: the key store synthesized for ASAP7 and timed at eclk 400 MHz (slow corner); its
# RAM wrapper is synthesized as flops here (no macro in a unit run).
synth-key:
	@BUILD_DIR=$(BUILD)/synth/hce_key_store bash syn/synth_unit.sh hce_key_store \
	  rtl/key/key.f eclk

formal:
	@bash dv/formal/run.sh $(BUILD)/formal

clean:
	rm -rf $(BUILD)
