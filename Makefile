# Abacus-HCE build: lint, test, elab, coverage, formal, mutants (CI: make ci runs all six, their
# suites in parallel, every test suite once in the coverage build), synth (top-level synthesis
# report), synth-core, synth-pad and synth-qm (unit synthesis reports). Every target writes only
# under $(BUILD). A missing tool or report fails the target.

BUILD    ?= $(CURDIR)/build
JOBS     ?= $(shell nproc)
CFGS     := datacenter_rot secure_boot
# Configuration options linted and elaborated beside the shipped configurations.
CFGS     += datacenter_rot_2r datacenter_rot_masked
# Fault detection by recomputation (incomplete option, doc/units/verify.rst): lint and elab.
CFGS     += datacenter_rot_verify
# AXI4-Stream inline path (incomplete option, doc/units/inline.rst): lint and elab.
CFGS     += datacenter_rot_inline
RTL_F    := rtl/hce.f
WAIVERS  := $(sort $(wildcard lint/*.vlt))
SV_RTL   := $(shell find rtl -name '*.sv' | sort)
SV_DV    := $(shell find dv -name '*.sv' | sort)
# Every protocol checker and bind file, compiled with hce_top as the top-level tests do.
SV_CHK   := $(sort $(wildcard dv/assert/hce_*_chk.sv)) $(sort $(wildcard dv/assert/hce_*_bind.sv))
# Modules linted on their own with default parameters (each file holds one module).
# The ASAP7 technology versions (rtl/tech/asap7, the layout and gate-level flows) are linted by
# lint-asap7.
LINT_MODS := $(filter-out hce_pkg hce_ecc_pkg,$(basename $(notdir \
               $(filter-out rtl/tech/asap7/%,$(SV_RTL)))))

# Test suites: dv/unit/<dir> for unit tests (<dir>.<value> runs it with the unit Makefile's
# configuration variable VAR_<dir> set to <value>), top-<cfg> for the top-level environment,
# model for the reference-model self-check, sw for the driver's host test. Each suite leaves at
# least one results*.xml under $(BUILD)/test/<suite>/.
UNIT_TESTS := async_fifo common_cells core pad \
              secded.2p_64 secded.2p_128 secded.2p_39 secded.1p_64 secded.1p_128 secded.1p_39 \
              cluster.128 cluster.64 qm.dc qm.sb qm.dcv csr.dc csr.sb csr.dcv \
              rdma.main rdma.small wdma.main wdma.small ctx.dc ctx.sb key.dc key.sb \
              disp.dc disp.sb cts_chain.8 cts_chain.4 cluster_ctx cts_tree.tree cts_tree.seq \
              cts_tree.dual \
              sampler eng_regs.dc eng_regs.sb inline.dc inline.small inline.w64 vfy_cmp.cmp \
              vfy_cmp.arb disp.dcv eng_regs.dcv cdc_ent
VAR_secded  := CFG
VAR_cluster := AXI_DATA_W
VAR_qm      := CONFIG
VAR_csr     := CONFIG
VAR_rdma    := CONFIG
VAR_wdma    := CONFIG
VAR_ctx     := CONFIG
VAR_key     := CONFIG
VAR_disp    := CONFIG
VAR_eng_regs := CONFIG
VAR_inline  := CONFIG
VAR_cts_chain := TMPL_WORDS
VAR_cts_tree := TB
VAR_vfy_cmp := TB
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
# The core with the silent-fault injection of the recompute option (test_core_sinj only).
UNIT_TESTS += core.sinj
ARGS_core.sinj := SINJ=1
TOP_TESTS  += top-datacenter_rot_2r
TOP_ARGS_datacenter_rot_2r := TESTCASE="test_smoke test_bulk_all_queues test_disp_pairing \
  test_pair_perf test_parity_retry test_hmac test_chain test_tree test_sessions \
  test_mac_sessions test_chain_perf test_csr_periphery"
# The recompute option at the top level: unverified paths and figures unchanged (the first six),
# verified traffic of every job kind, error ends, pairing, cover points, latency and rate figures
# (test_vfy_*), every read-only register written (test_ro_writes); test_vfy_one_read,
# test_vfy_session_fault and test_vfy_tree_spill need parts not yet built (doc/units/verify.rst,
# Not built; dv/known_failures.txt).
TOP_TESTS  += top-datacenter_rot_verify
TOP_ARGS_datacenter_rot_verify := TESTCASE="test_smoke test_bulk_all_queues test_disp_pairing \
  test_latency test_tree_spill test_reliability_matrix test_vfy_traffic test_vfy_latency \
  test_vfy_silent test_vfy_random test_vfy_abort test_vfy_pairing test_vfy_cover \
  test_vfy_perf test_vfy_one_read test_vfy_session_fault test_vfy_tree_spill \
  test_vfy_mem_change test_vfy_poison test_ro_writes"
# Suites with the masked Keccak option: the core unit bench with MASKED_KECCAK = 1 (the core's
# default set with the masked tests; the leakage test is make -C dv/unit/core MASKED=1 leak),
# the cluster bench with the option (masked jobs, their figures and the entropy time-out, and
# the unmasked modes, aborts and MACs in the masked build), and a Datacenter-RoT top-level
# subset (the Keccak paths unmasked, test_masked: masked jobs through the entropy port,
# test_masked_keys: two-share keys, MASKED_ONLY, zeroize races and key-share and share-bank
# injection, test_masked_sessions: masked sessions and their CTX_INVALID refusals, test_ro_writes:
# every read-only register written, ENT_STATUS among them).
UNIT_TESTS += core.masked cluster.masked key.masked
ARGS_key.masked := MASKED=1
ARGS_core.masked := MASKED=1
ARGS_cluster.masked := MASKED=1 \
  COCOTB_TEST_MODULES=test_cluster_masked,test_cluster_modes,test_cluster_abort,test_cluster_mac
TOP_TESTS  += top-datacenter_rot_masked
TOP_ARGS_datacenter_rot_masked := TESTCASE="test_smoke test_bulk_all_queues test_sessions \
  test_mac_sessions test_chain test_tree test_csr_periphery test_masked test_masked_keys \
  test_masked_sessions test_ro_writes"
# The inline path at the top level: the stream ports, registers and RAS paths, the APPEND job
# path (closed-length jobs), the specification's end-to-end, latency, throughput and
# mixed-traffic tests, an engine-only reset and an enable toggled under traffic, and a subset
# showing the memory-job paths unchanged beside the inline unit.
TOP_TESTS  += top-datacenter_rot_inline
TOP_ARGS_datacenter_rot_inline := TESTCASE="test_smoke test_bulk_all_queues test_csr_periphery \
  test_ras_paths test_inline_regs test_inline_errors test_inline_random test_inline_latency \
  test_inline_mixed test_inline_append test_inline_perf test_inline_ereset \
  test_inline_ereset_held test_inline_enable_toggle test_inline_status_count"
SUITES     := model sw $(UNIT_TESTS) $(TOP_TESTS)
# make coverage: every unit and top-level suite (a suite added to UNIT_TESTS or TOP_TESTS is in it).
COV_SUITES := $(UNIT_TESTS) $(TOP_TESTS)

VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
VERIBLE   ?= verible-verilog-format
VERIBLE_LINT ?= verible-verilog-lint

.PHONY: all ci lint lint-verilator lint-slang lint-format lint-sw test test-run elab synth \
        synth-core synth-pad synth-qm synth-disp synth-key synth-vfy formal formal-run coverage \
        cov-run cov-report mutants mutants-run mutants-report lint-log elab-log clean \
        $(addprefix test-,$(SUITES)) $(addprefix cov-,$(SUITES)) $(addprefix mutant-,$(MUTANTS))

all: ci

# ------------------------------------------------------------------------------------------------
# ci: lint, elab, formal, mutants and every test suite as one parallel run (JOBS jobs), the
# longest suites first; then each target's verdict. The test suites run once, in the coverage
# build (cov-<suite>: the same tests and seeds as make test, assertions on, built with
# HCE_COVERAGE=1), and give both the test verdict (summarize.py over $(BUILD)/cov) and the
# coverage figure (cov-report). Fails when any of them fails. Each target's wall-clock time is
# printed at the end ($(BUILD)/times).
# ------------------------------------------------------------------------------------------------
CI_FIRST := cov-top-datacenter_rot cov-top-secure_boot cov-cluster.128 cov-cluster.64 \
            cov-top-datacenter_rot_2r cov-cluster.r2

ci:
	@rm -rf $(BUILD)/times && mkdir -p $(BUILD)/times $(BUILD)/cov && date +%s > $(BUILD)/times/ci.start
	-@$(MAKE) --no-print-directory -k -j$(JOBS) $(CI_FIRST) timed-mutants-run cov-run \
	  $(addprefix cov-,$(filter-out $(COV_SUITES),$(SUITES))) timed-formal-run timed-lint-log \
	  timed-elab-log
	@rc=0; \
	  echo "== lint";     cat $(BUILD)/lint.log;   grep -q '^LINT PASS' $(BUILD)/lint.log || rc=1; \
	  echo "== elab";     cat $(BUILD)/elab.log;   grep -q '^ELAB PASS' $(BUILD)/elab.log || rc=1; \
	  echo "== test (coverage build)"; \
	    python3 dv/tools/summarize.py $(BUILD)/cov $(SUITES) > $(BUILD)/cov/ci_tests.txt || rc=1; \
	    cat $(BUILD)/cov/ci_tests.txt; \
	  echo "== coverage"; \
	    $(MAKE) --no-print-directory timed-cov-report > $(BUILD)/cov/report.log 2>&1 || rc=1; \
	    cat $(BUILD)/cov/report.log; \
	  echo "== formal";   cat $(BUILD)/formal/summary.txt; \
	    grep -q '^FORMAL PASS' $(BUILD)/formal/summary.txt || rc=1; \
	  echo "== mutants";  $(MAKE) --no-print-directory mutants-report || rc=1; \
	  date +%s > $(BUILD)/times/ci.end; \
	  echo "== wall-clock times"; python3 dv/tools/summarize.py --times $(BUILD)/times; \
	  echo "== test verdict (coverage build)"; tail -1 $(BUILD)/cov/ci_tests.txt; \
	  exit $$rc

# timed-<target>: <target> with its start and end time in $(BUILD)/times (make ci).
timed-%:
	@mkdir -p $(BUILD)/times && date +%s > $(BUILD)/times/$*.start
	-@$(MAKE) --no-print-directory -k $*; rc=$$?; date +%s > $(BUILD)/times/$*.end; exit $$rc

lint-log:
	@{ $(MAKE) --no-print-directory lint && echo "LINT PASS" || echo "LINT FAIL"; } \
	  > $(BUILD)/lint.log 2>&1

elab-log:
	@{ $(MAKE) --no-print-directory elab && echo "ELAB PASS" || echo "ELAB FAIL"; } \
	  > $(BUILD)/elab.log 2>&1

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
	-@$(MAKE) --no-print-directory -k -j$(JOBS) test-run
	@python3 dv/tools/summarize.py $(BUILD) $(SUITES)

test-run: $(addprefix test-,$(SUITES))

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
# an undriven or a multiply driven net. The one intended latch is the enable latch of the
# generic clock-gate model (rtl/tech/hce_tech_clkgate.sv, replaced by the library's clock-gating
# cell in a technology build); latches from any other source file fail. A named signal that the
# front end drives with an undefined constant fails too: a flop bit assigned only under reset
# reaches synthesis as x, not as a held 0, and later optimization may fold it to 1.
# ------------------------------------------------------------------------------------------------
elab:
	@mkdir -p $(BUILD)/elab
	@set -e; for cfg in $(CFGS); do \
	  echo "yosys elab hce_top ($$cfg)"; \
	  $(YOSYS) -q -l $(BUILD)/elab/$$cfg.log -p "read_slang --top hce_top -F $(RTL_F) \
	    -F rtl/cfg/$$cfg.f; write_verilog -noattr $(BUILD)/elab/$$cfg.v; \
	    hierarchy -check -top hce_top; proc; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr %u %u \
	      a:src=*rtl/tech/hce_tech_clkgate.sv* %d; flatten; opt_clean; \
	    check -assert" > /dev/null || { echo "elab failed ($$cfg): $(BUILD)/elab/$$cfg.log"; \
	    exit 1; }; \
	  { [ -s $(BUILD)/elab/$$cfg.v ] && \
	    ! grep -E "^ *assign [^_][^=]*=.*[0-9]+'[hb][0-9a-fx]*x" $(BUILD)/elab/$$cfg.v; } || { \
	    echo "elab failed ($$cfg): front-end netlist missing or signals read as undefined"; \
	    exit 1; }; \
	  rm -f $(BUILD)/elab/$$cfg.v; \
	done; echo "elab: $(words $(CFGS)) configurations clean"

# ------------------------------------------------------------------------------------------------
# synth: the whole hce_top (Datacenter-RoT) synthesized for ASAP7 and timed at aclk 500 MHz and
# eclk 400 MHz (slow corner); RAM wrappers as macros, each unit kept as its own module.
# synth-core: one core cluster synthesized for ASAP7 and timed at eclk 400 MHz (slow corner),
# its RAM wrappers (node stack, tree template) black-box macros as in make synth.
# ------------------------------------------------------------------------------------------------
synth:
	@BUILD_DIR=$(BUILD)/synth/hce_top bash syn/synth_unit.sh hce_top \
	  rtl/hce.f,rtl/cfg/datacenter_rot.f top

# SHA2_RPC=2: the cluster with two SHA-2 rounds per cycle (its own build folder).
# MASKED=1: the cluster with the masked Keccak option (its own build folder).
SHA2_RPC ?= 1
MASKED ?= 0
SYN_CORE_DIR := $(BUILD)/synth/hce_cluster$(if $(filter 2,$(SHA2_RPC)),_r2)$(if \
                $(filter 1,$(MASKED)),_masked)
synth-core:
	@mkdir -p $(SYN_CORE_DIR)
	@echo "-GSHA2_ROUNDS_PER_CYCLE=$(SHA2_RPC)" > $(SYN_CORE_DIR)/rpc.f
	@echo "-GMASKED_KECCAK=$(MASKED)" >> $(SYN_CORE_DIR)/rpc.f
	@BUILD_DIR=$(SYN_CORE_DIR) SYN_RAM_MACROS=1 bash syn/synth_unit.sh hce_cluster \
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

# synth-vfy: one compare channel of the recompute option synthesized for ASAP7 and timed at
# eclk 400 MHz (slow corner).
synth-vfy:
	@BUILD_DIR=$(BUILD)/synth/hce_vfy_cmp bash syn/synth_unit.sh hce_vfy_cmp \
	  rtl/disp/disp.f eclk

# synth-key: the key store synthesized for ASAP7 and timed at eclk 400 MHz (slow corner); its
# RAM wrapper is synthesized as flops here (no macro in a unit run).
synth-key:
	@BUILD_DIR=$(BUILD)/synth/hce_key_store bash syn/synth_unit.sh hce_key_store \
	  rtl/key/key.f eclk

# ------------------------------------------------------------------------------------------------
# Physical design and gate level (outside the per-landing CI: hours of layout, minutes of
# gate-level synthesis and simulation).
# pnr: first pnr-check (no layout starts when it fails), then every layout unit of
#   syn/pnr/units.txt (Secure-boot) through the OpenROAD flow for ASAP7, PNR_JOBS units at once
#   (default 1; PNR_UNITS for a subset, NUM_CORES for each flow), going on past a unit whose
#   flow fails; then pnr-sta; then syn/pnr/report.py reads every unit's reports and the
#   assembled timing, prints the table and decides: it fails on an unrouted net, a DRC
#   violation, negative slack at WC or BC (of a unit or of the assembled top level), or a
#   missing or unreadable report. pnr-report: the table alone.
# pnr-sta: the whole Secure-boot top level assembled from the layout units and timed at WC and
#   BC: syn/pnr/assemble_netlist.py writes the netlist into PNR_BUILD/sta (each unit instance
#   from its unit folder: routed netlist with SPEF, else the flow's synthesis netlist, else
#   synthesized with the glue by Yosys), syn/pnr/assemble_sta.tcl times it with OpenSTA
#   (syn/hce.sdc, the flow's liberty lists) into PNR_BUILD/sta/hce_sta.rpt and
#   hce_paths_<corner>.rpt; fails on a missing input, a link or port mismatch, a routed
#   instance without parasitics or a constraint problem (not on negative slack: report.py
#   judges that).
# pnr-check: syn/pnr/check_units.py on slang's AST of the Secure-boot top level (written to
#   PNR_BUILD, removed after): fails when the unit, glue and none lines of units.txt do not
#   cover every instance of the hierarchy, or name a path that is not an instance.
# gl-smoke: the Secure-boot top level synthesized into ASAP7 cells (syn/gl/run.sh) runs the
#   top-level test_smoke in Verilator. gl-xcheck: the same netlist from unknown state in Icarus
#   with the platform's cell models: every control output known after both resets release.
# test-ram: the unit tests of the RAM users on the ASAP7 RAM wrappers and the macro models.
# cluster-area: cells and flops of every submodule of one core cluster (syn/cluster_area.sh).
# ------------------------------------------------------------------------------------------------
PNR_BUILD ?= $(BUILD)/pnr
PNR_JOBS  ?= 1
PNR_UNITS ?= $(shell awk '!/^\#/ && NF && $$1 !~ /^(ports|glue|none)$$/ { print $$1 }' \
               syn/pnr/units.txt)
GL_BUILD  ?= $(BUILD)/gl
ASAP7_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
              $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

.PHONY: pnr pnr-check pnr-report pnr-sta gl-netlist gl-smoke gl-xcheck test-ram cluster-area \
        lint-asap7

# The ASAP7 RAM wrappers at each size they take in the two configurations and in test-ram.
lint-asap7:
	@set -e; for g in "2p 72 512" "2p 73 64" "2p 72 256" "2p 72 8" "2p 72 4096" "2p 138 256" \
	    "2p 137 32" "2p 72 128" "1p 72 16" "1p 72 128"; do set -- $$g; \
	  $(VERILATOR) --lint-only -Wall --top-module hce_tech_ram_$$1 -GWIDTH=$$2 -GDEPTH=$$3 \
	    -F rtl/tech/asap7/sim.f || { echo "lint failed: ASAP7 hce_tech_ram_$$1 $$2 x $$3"; \
	    exit 1; }; done; echo "verilator -Wall: ASAP7 RAM wrappers clean"

pnr: pnr-check
	@mkdir -p $(PNR_BUILD)
	@printf '%s\n' $(PNR_UNITS) | xargs -P $(PNR_JOBS) -I{} sh -c 'PNR_BUILD=$(PNR_BUILD) \
	  bash syn/pnr/run_unit.sh {} > $(PNR_BUILD)/{}.log 2>&1 && echo "pnr: {} done" || \
	  echo "pnr: {} failed, see $(PNR_BUILD)/{}.log"'
	@$(MAKE) --no-print-directory pnr-sta PNR_BUILD=$(PNR_BUILD) || \
	  echo "pnr: assembled timing failed (make pnr-sta)"
	@python3 syn/pnr/report.py $(PNR_BUILD)

# The flow's liberty lists of a corner (WC_LIB_FILES, BC_LIB_FILES) as syn/pnr/config.mk sets
# them.
pnr_libs = MAKEFLAGS= make --no-print-directory -C $(FLOW_HOME) \
  DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk WORK_HOME=$(PNR_BUILD)/sta/flow HCE_ROOT=$(CURDIR) \
  HCE_PNR_TOP=hce_top HCE_PNR_NICK=hce_top print-$(1)_LIB_FILES | sed -n 's/^$(1)_LIB_FILES: //p'

pnr-sta:
	@[ -n "$(FLOW_HOME)" ] || { echo "pnr-sta: FLOW_HOME must point at the OpenROAD flow"; exit 1; }
	@mkdir -p $(PNR_BUILD)/sta
	@rm -f $(PNR_BUILD)/sta/hce_sta.rpt
	@python3 syn/pnr/assemble_netlist.py $(PNR_BUILD) $(PNR_BUILD)/sta
	@wc="$$($(call pnr_libs,WC))"; bc="$$($(call pnr_libs,BC))"; \
	  [ -n "$$wc" ] && [ -n "$$bc" ] || { echo "pnr-sta: no liberty lists from the flow"; exit 1; }; \
	  if HCE_STA_DIR=$(PNR_BUILD)/sta WC_LIB_FILES="$$wc" BC_LIB_FILES="$$bc" \
	      nice -n 3 sta -no_init -exit syn/pnr/assemble_sta.tcl > $(PNR_BUILD)/sta/sta.log 2>&1; then \
	    grep '^assemble_sta.tcl:' $(PNR_BUILD)/sta/sta.log; cat $(PNR_BUILD)/sta/hce_sta.rpt; \
	  else grep '^assemble_sta.tcl:\|^Error' $(PNR_BUILD)/sta/sta.log; \
	    echo "pnr-sta: failed, see $(PNR_BUILD)/sta/sta.log"; rm -f $(PNR_BUILD)/sta/hce_sta.rpt; \
	    exit 1; fi

pnr-report:
	@python3 syn/pnr/report.py $(PNR_BUILD)

pnr-check:
	@mkdir -p $(PNR_BUILD)
	@$(SLANG) -q --top hce_top -F $(RTL_F) -F rtl/cfg/secure_boot.f \
	    --ast-json $(PNR_BUILD)/check_units_ast.json && \
	  python3 syn/pnr/check_units.py $(PNR_BUILD)/check_units_ast.json syn/pnr/units.txt; \
	  rc=$$?; rm -f $(PNR_BUILD)/check_units_ast.json; exit $$rc

gl-netlist:
	@bash syn/gl/run.sh $(GL_BUILD)

gl-smoke: gl-netlist
	@$(MAKE) --no-print-directory -C dv/top CFG=secure_boot TESTCASE=test_smoke \
	  NETLIST=$(GL_BUILD)/hce_top_vl.v BUILD_DIR=$(BUILD)/test/gl-smoke

gl-xcheck: gl-netlist
	@iverilog -g2012 -o $(GL_BUILD)/xcheck.vvp -s hce_gl_xcheck_tb $(ASAP7_CELLS) \
	  $(GL_BUILD)/hce_top_gl.v $(addprefix rtl/tech/asap7/model/,$(shell cat \
	  rtl/tech/asap7/model/model.f)) dv/top/gl/hce_gl_xcheck_tb.sv \
	  > $(GL_BUILD)/xcheck_build.log 2>&1 || { echo "gl-xcheck: build failed, see \
	  $(GL_BUILD)/xcheck_build.log"; exit 1; }
	@vvp -n $(GL_BUILD)/xcheck.vvp > $(GL_BUILD)/xcheck.log 2>&1; rc=$$?; \
	  grep '^gl-xcheck' $(GL_BUILD)/xcheck.log; \
	  grep -q '^gl-xcheck: PASS' $(GL_BUILD)/xcheck.log && [ $$rc -eq 0 ]

RAM_TECH_F := $(CURDIR)/rtl/tech/asap7/sim.f
test-ram:
	@mkdir -p $(BUILD)/test/ram
	@fail=0; for t in "secded CFG=2p_64 RAM_DEPTH=128" "secded CFG=1p_64 RAM_DEPTH=128" \
	    "ctx CONFIG=dc" "key CONFIG=dc"; do \
	  set -- $$t; d=$$1; shift; n=$$d.$$(echo $$1 | cut -d= -f2); \
	  if $(MAKE) --no-print-directory -C dv/unit/$$d TECH_F=$(RAM_TECH_F) $$* \
	      BUILD_DIR=$(BUILD)/test/ram/$$n > $(BUILD)/test/ram/$$n.log 2>&1 && \
	      ! grep -rq '<failure\|<error' $(BUILD)/test/ram/$$n --include='results*.xml'; then \
	    echo "PASS  $$n on the ASAP7 macro models"; \
	  else echo "FAIL  $$n on the ASAP7 macro models ($(BUILD)/test/ram/$$n.log)"; fail=1; fi; \
	done; [ $$fail -eq 0 ]

cluster-area:
	@bash syn/cluster_area.sh $(BUILD)/synth/cluster_area

# coverage: every unit and top-level suite of make test (both shipped configurations, the same
# tests and seeds) built with HCE_COVERAGE=1 (Verilator --coverage-line --coverage-user) into
# $(BUILD)/cov, merged with verilator_coverage; dv/tools/cov_report.py writes the per-folder
# table of lines and branches and the test plan's cover points to $(BUILD)/cov/report.txt and
# fails below 90 %, on a point without a hit (unless dv/known_coverage_gaps.txt lists it), on a
# file of rtl/ without coverage points (unless dv/tools/cov_exclude.txt excludes it) and on a
# suite or top-level test without coverage data. A test that fails in the coverage build fails
# the target as in make test.
# ------------------------------------------------------------------------------------------------
coverage:
	-@$(MAKE) --no-print-directory -k -j$(JOBS) $(CI_FIRST) cov-run
	@$(MAKE) --no-print-directory cov-report

cov-run: $(addprefix cov-,$(COV_SUITES))

# cov-<suite>: the suite of make test in the coverage build ($(BUILD)/cov); model and sw have no
# coverage data (make ci runs them here too, so that every test verdict comes from one tree).
$(addprefix cov-,$(SUITES)): cov-%:
	@mkdir -p $(BUILD)/times && date +%s > $(BUILD)/times/cov-$*.start
	-@$(MAKE) --no-print-directory BUILD=$(BUILD)/cov HCE_COVERAGE=1 test-$*
	@date +%s > $(BUILD)/times/cov-$*.end

# The test summary of the coverage build, then the merge and the report (cov_report.py fails on
# a suite or top-level test without coverage data, see its header).
cov-report:
	@mkdir -p $(BUILD)/cov
	@python3 dv/tools/summarize.py $(BUILD)/cov $(COV_SUITES) > $(BUILD)/cov/tests.txt; rc=$$?; \
	  echo "tests of the coverage build ($(BUILD)/cov/tests.txt): $$(tail -1 $(BUILD)/cov/tests.txt \
	    | sed 's/ passed,/ passing,/')"; \
	  python3 dv/tools/cov_report.py $(BUILD)/cov $(BUILD)/cov/report.txt $(COV_SUITES) || rc=1; \
	  exit $$rc

# ------------------------------------------------------------------------------------------------
# formal: every SymbiYosys proof of dv/formal (run.sh); an undecided or failed proof fails.
# ------------------------------------------------------------------------------------------------
formal:
	@bash dv/formal/run.sh $(BUILD)/formal

formal-run:
	@mkdir -p $(BUILD)/formal
	@{ bash dv/formal/run.sh $(BUILD)/formal && echo "FORMAL PASS" || echo "FORMAL FAIL"; } \
	  > $(BUILD)/formal/summary.txt 2>&1

# ------------------------------------------------------------------------------------------------
# mutants: every row of dv/mutants/mutants.tsv applied to its own copy of the tree and run
# against its test (dv/mutants/run.py); fails unless each row's result is its expected column
# (killed: KILLED; waived: SURVIVED; equivalent: proof passed and SURVIVED).
# ------------------------------------------------------------------------------------------------
MUTANTS := $(shell awk -F'\t' '!/^\#/ && NF > 1 {print $$1}' dv/mutants/mutants.tsv)

mutants:
	-@$(MAKE) --no-print-directory -k -j$(JOBS) mutants-run
	@$(MAKE) --no-print-directory mutants-report

mutants-run: $(addprefix mutant-,$(MUTANTS))

$(addprefix mutant-,$(MUTANTS)): mutant-%:
	-@python3 dv/mutants/run.py $(BUILD)/mutants --only $* > /dev/null 2>&1

mutants-report:
	@python3 dv/mutants/run.py $(BUILD)/mutants --report

clean:
	rm -rf $(BUILD)
