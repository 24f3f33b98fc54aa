# ============================================================================
# Makefile : lint, tests, formal, elaboration, synthesis and mutants
# ============================================================================

include tools/tools.mk

# ============================================================================
# Settings
# ============================================================================
BUILD_DIR      := build
BUILDS         := build_a build_b build_formal
TOP            := rp_tm

# Lookup block: top, builds and test list
LKP_TOP        := rp_lkp
LKP_BUILDS     := lkp_default
LKP_TESTS      := dv/lkp/tests.txt
LKP_UNITS      := rp_lkp_head rp_lkp_trie rp_lkp_acl rp_lkp_rule rp_lkp_upd rp_lkp_out rp_lkp_csr

# TOP:BUILD pairs checked by lint and elab, and the test lists of make test
LINT_PAIRS     ?= $(addprefix $(TOP):,$(BUILDS)) $(addprefix $(LKP_TOP):,$(LKP_BUILDS))
TEST_LISTS     ?= dv/tests.txt $(LKP_TESTS)
MODELS         := dv/models/models.f
JOBS           ?= $(shell nproc)
UNITS          ?=

VERILATOR      ?= verilator
VERILATOR_FLAGS ?=
VERILATOR_COVERAGE ?= verilator_coverage
COVERAGE_DIR   := $(BUILD_DIR)/coverage
COVERAGE_FLAGS  = --coverage-line --coverage-user dv/coverage.vlt
COVERAGE_BLOCKS ?= tm lkp
SLANG          ?= slang
VERIBLE_FORMAT ?= verible-verilog-format
VERIBLE_LINT   ?= verible-verilog-lint
PYTHON         ?= python3

HDL_FILES       = $(sort $(wildcard rtl/*.v rtl/*.vh syn/*.v) \
                  $(shell find dv -name '*.sv' -o -name '*.svh' -o -name '*.v'))

# ASAP7 slow corner, macros last
LIB_DIR         = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SLOW_LIBS       = $(LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                  $(LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                  $(LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                  $(LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                  $(LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
MACRO_LIBS      = $(LIB_DIR)/fakeram7_2048x39.lib $(LIB_DIR)/fakeregfile_128x64.lib \
                  $(LIB_DIR)/fakeregfile_64x64.lib

# Layout runs: the formal build whole, then units at build A sizes
PNR_RUNS       ?= build_formal rp_mcast rp_bufmgr rp_pfcwd rp_deq rp_sched rp_csr
PNR_CORES      ?= 4
PNR_WORK        = $(abspath $(BUILD_DIR)/pnr)

# Gate-level simulation of build A
GLS_NETLIST     = $(BUILD_DIR)/synth/build_a/rp_tm.v
GLS_CELLS       = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v))
GLS_TIMEOUT    ?= 7200

# Top and file list of a layout run: build_* is a whole build, else a unit
# at build A sizes. $(call run_setup,RUN) sets top and list in the shell.
run_setup = case $(1) in \
              build_*) top=$(TOP); list=rtl/$(1).f ;; \
              *) top=$(1); list=rtl/build_a.f ;; \
            esac

# One check: prints PASS or FAIL with its name and sets status on failure.
# $(call check,NAME,LOG,COMMAND)
check = if $(3) > $(2) 2>&1; then echo "PASS  $(1)"; \
        else echo "FAIL  $(1)  $(2)"; status=1; fi

# Slack of one synthesis run: fails when its summary shows a negative worst
# setup or reset slack, or lacks either line. $(call slack_check,NAME,SUMMARY)
slack_check = if awk '/^worst (setup|reset) slack/ { seen[$$2]++; \
                if ($$NF !~ /^-?[0-9]+(\.[0-9]+)?$$/ || $$NF < 0) bad = 1 } \
                END { exit bad || seen["setup"] != 1 || seen["reset"] != 1 }' $(2) > /dev/null 2>&1; \
              then echo "PASS  $(1)"; else echo "FAIL  $(1)  $(2)"; status=1; fi

.PHONY: lkp-lint lkp-test lkp-coverage lkp-capacity lkp-test-verilator lkp-elab lkp-synth lkp-synth-units
.PHONY: lint format-check format test test-verilator coverage mutants tb-verilator formal elab synth \
        synth-units pnr equiv gls check-tools clean

# ============================================================================
# Lint
# ============================================================================
lint:
	@mkdir -p $(BUILD_DIR)/lint
	@status=0; \
	for pair in $(LINT_PAIRS); do \
	  top=$${pair%%:*}; build=$${pair#*:}; \
	  $(call check,lint verilator $$build,$(BUILD_DIR)/lint/verilator_$$build.log,\
	    $(VERILATOR) --lint-only -Wall --top-module $$top -f rtl/$$build.f -F $(MODELS)); \
	  $(call check,lint slang $$build,$(BUILD_DIR)/lint/slang_$$build.log,\
	    $(SLANG) --top $$top -f rtl/$$build.f -F $(MODELS)); \
	done; \
	$(call check,lint format,$(BUILD_DIR)/lint/format.log,$(MAKE) -s format-check); \
	$(call check,lint verible,$(BUILD_DIR)/lint/verible.log,\
	  $(VERIBLE_LINT) --rules_config=.rules.verible_lint $(HDL_FILES)); \
	exit $$status

format-check:
	@status=0; \
	for file in $(HDL_FILES); do \
	  $(VERIBLE_FORMAT) --verify $$file > /dev/null 2>&1 || { echo "$$file would change"; status=1; }; \
	done; \
	exit $$status

format:
	$(VERIBLE_FORMAT) --inplace $(HDL_FILES)

# ============================================================================
# Tests
# ============================================================================
# Each list's known issues sit beside it in known_issues.txt. SKIP_RERUNS=1
# leaves out the tests that make coverage runs and judges under Verilator.
test:
	@status=0; \
	for list in $(TEST_LISTS); do \
	  logs=$(BUILD_DIR)/tests/$$(basename $$(dirname $$list)); mkdir -p $$logs; \
	  $(PYTHON) dv/run_tests.py --sim '$(SIM_RUN)' --random-init '$(SIM_RANDOM_INIT)' \
	    --tests $$list --known $$(dirname $$list)/known_issues.txt --logs $$logs \
	    --results $$logs/results.tsv $(if $(SKIP_RERUNS),--skip-reruns) --jobs $(JOBS) || status=1; \
	done; \
	exit $$status

# Every test of the list under Verilator, for coverage (VERILATOR_FLAGS)
test-verilator:
	@mkdir -p $(BUILD_DIR)/tests-verilator
	@$(PYTHON) dv/run_tests.py --verilator $(VERILATOR) --verilator-all \
	  --verilator-flags '$(VERILATOR_FLAGS)' --tests dv/tests.txt \
	  --known dv/known_issues.txt --logs $(BUILD_DIR)/tests-verilator --jobs $(JOBS)

# Tests on the list's verilator: lines, merged line and branch coverage of rtl/
# Each block has its own test list, files that count, exclusions and cover
# points, beside its test list.
coverage:
	@status=0; \
	for block in $(COVERAGE_BLOCKS); do \
	  case $$block in \
	    tm)  tests=dv/tests.txt; files='rtl/*' ;; \
	    lkp) tests=$(LKP_TESTS); files='rtl/rp_lkp*' ;; \
	  esac; \
	  folder=$$(dirname $$tests); data=$(COVERAGE_DIR)/$$block; \
	  rm -rf $$data/data; mkdir -p $$data/data; \
	  $(PYTHON) dv/run_tests.py --verilator $(VERILATOR) --verilator-flags '$(COVERAGE_FLAGS)' \
	    --coverage-dir $$data/data --tests $$tests --known $$folder/known_issues.txt \
	    --logs $$data --results $$data/results.tsv --jobs $(JOBS) || status=1; \
	  if ls $$data/data/*.dat > /dev/null 2>&1 && \
	    $(VERILATOR_COVERAGE) --write $$data/merged.dat $$data/data/*.dat; then \
	    $(PYTHON) dv/coverage_check.py $$data/merged.dat --files "$$files" \
	      --exclusions $$folder/coverage_exclusions.txt --cover-points $$folder/cover_points.txt \
	      --holes $$data/holes.txt || status=1; \
	  else \
	    echo "FAIL  coverage data of $$block missing or not merged"; status=1; \
	  fi; \
	done; \
	exit $$status

# BASELINES names results files of make test on the same tree, whose passed
# tests need no baseline run.
mutants:
	@mkdir -p $(BUILD_DIR)/mutants
	@$(PYTHON) dv/mutants/run_mutants.py --sim '$(SIM_RUN)' --build '$(SIM_BUILD)' \
	  --units '$(UNITS)' --tests $(TEST_LISTS) --work $(BUILD_DIR)/mutants --jobs $(JOBS) \
	  $(if $(BASELINES),--baselines $(BASELINES))

tb-verilator:
	@test -f dv/tb/tb.f || { echo "dv/tb/tb.f is missing"; exit 1; }
	@mkdir -p $(BUILD_DIR)/tb-verilator
	@$(PYTHON) dv/run_tests.py --verilator $(VERILATOR) --verilator-flags '$(VERILATOR_FLAGS)' \
	  --only vl_top_smoke vl_top_b_smoke --logs $(BUILD_DIR)/tb-verilator --jobs 2

# ============================================================================
# Formal proofs on the formal build (TASKS, or every task of the proof file)
# ============================================================================
TASKS           ?=

formal:
	@mkdir -p $(BUILD_DIR)/formal
	@$(PYTHON) dv/formal/run_formal.py --work $(BUILD_DIR)/formal --jobs $(JOBS) $(TASKS)

# ============================================================================
# Elaboration and synthesis
# ============================================================================
elab:
	@mkdir -p $(BUILD_DIR)/elab
	@status=0; \
	for pair in $(LINT_PAIRS); do \
	  top=$${pair%%:*}; build=$${pair#*:}; \
	  $(call check,elab $$build,$(BUILD_DIR)/elab/$$build.log,$(call elab_command,$$top,rtl/$$build.f)); \
	done; \
	exit $$status

synth:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must name the OpenROAD flow scripts folder"; exit 1; }
	@status=0; \
	for build in build_a build_b; do \
	  mkdir -p $(BUILD_DIR)/synth/$$build; rm -f $(BUILD_DIR)/synth/$$build/summary.txt; \
	  $(call check,synth $$build,$(BUILD_DIR)/synth/$$build/synth.log,\
	    $(call synth_command,$(TOP),rtl/$$build.f,syn/rp_tm.sdc,$(BUILD_DIR)/synth/$$build,$(SLOW_LIBS) $(MACRO_LIBS))); \
	  test -f $(BUILD_DIR)/synth/$$build/summary.txt && cat $(BUILD_DIR)/synth/$$build/summary.txt; \
	  $(call slack_check,slack $$build,$(BUILD_DIR)/synth/$$build/summary.txt); \
	done; \
	exit $$status

# Each unit alone with build A parameters (UNITS, or every unit)
SYNTH_UNITS    ?= rp_admit rp_bufmgr rp_qmgr rp_deq rp_sched rp_pfcwd rp_csr rp_mcast
UNIT_LIST      ?= rtl/build_a.f

synth-units:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must name the OpenROAD flow scripts folder"; exit 1; }
	@status=0; \
	for unit in $(or $(UNITS),$(SYNTH_UNITS)); do \
	  mkdir -p $(BUILD_DIR)/synth/$$unit; rm -f $(BUILD_DIR)/synth/$$unit/summary.txt; \
	  $(call check,synth $$unit,$(BUILD_DIR)/synth/$$unit/synth.log,\
	    $(call synth_command,$$unit,$(UNIT_LIST),syn/rp_tm.sdc,$(BUILD_DIR)/synth/$$unit,$(SLOW_LIBS) $(MACRO_LIBS))); \
	  test -f $(BUILD_DIR)/synth/$$unit/summary.txt && cat $(BUILD_DIR)/synth/$$unit/summary.txt; \
	  $(call slack_check,slack $$unit,$(BUILD_DIR)/synth/$$unit/summary.txt); \
	done; \
	exit $$status

# ============================================================================
# Layout, equivalence and gate-level tests
# ============================================================================
# Each run is synthesized, laid out from scratch and checked. The layout
# settings are in syn/pnr.
pnr:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must name the OpenROAD flow scripts folder"; exit 1; }
	@status=0; \
	for run in $(PNR_RUNS); do \
	  $(call run_setup,$$run); \
	  start=$$(date +%s); \
	  results=$(PNR_WORK)/results/asap7/$$run/base; \
	  for folder in results logs reports objects; do rm -rf $(PNR_WORK)/$$folder/asap7/$$run; done; \
	  mkdir -p $(BUILD_DIR)/synth/$$run $$results; \
	  if $(call pnr_synth_command,$$top,$$list,syn/rp_tm.sdc,$(BUILD_DIR)/synth/$$run,$(SLOW_LIBS) $(MACRO_LIBS)) \
	       > $(BUILD_DIR)/synth/$$run/synth.log 2>&1 \
	     && cp $(BUILD_DIR)/synth/$$run/$$top.v $$results/1_2_yosys.v \
	     && cp syn/pnr/rp_pnr.sdc $$results/1_2_yosys.sdc \
	     && $(call pnr_command,$$run,$$top,$(CURDIR)/$(BUILD_DIR)/synth/$$run/$$top.v,$(PNR_WORK)) \
	       > $(PNR_WORK)/$$run.log 2>&1; then \
	    $(PYTHON) syn/pnr/check_pnr.py $$run $(PNR_WORK)/reports/asap7/$$run/base \
	      $(PNR_WORK)/logs/asap7/$$run/base || status=1; \
	  else \
	    echo "FAIL  $$run  synthesis or layout stopped, see $(PNR_WORK)/$$run.log"; status=1; \
	  fi; \
	  echo "      $$run took $$(( $$(date +%s) - start )) s"; \
	done; \
	exit $$status

# Routed netlists of make pnr against their RTL
equiv:
	@mkdir -p $(BUILD_DIR)/equiv
	@status=0; \
	for run in $(PNR_RUNS); do \
	  $(call run_setup,$$run); \
	  start=$$(date +%s); \
	  $(call check,equiv $$run,$(BUILD_DIR)/equiv/$$run.log,\
	    $(call equiv_command,$$top,$$list,$(PNR_WORK)/results/asap7/$$run/base/6_final.v,\
	    $(BUILD_DIR)/synth/$$run/stages,$(BUILD_DIR)/equiv/$$run,$(SLOW_LIBS))); \
	  tail -1 $(BUILD_DIR)/equiv/$$run.log; \
	  echo "      $$run took $$(( $$(date +%s) - start )) s"; \
	done; \
	exit $$status

# Build A netlist of make synth in the simulator, with the RAM models
gls:
	@test -f $(GLS_NETLIST) || { echo "$(GLS_NETLIST) is missing, run make synth first"; exit 1; }
	@test -z "$$(find rtl -newer $(GLS_NETLIST) -name '*.v*')" || \
	  { echo "rtl/ is newer than $(GLS_NETLIST), run make synth first"; exit 1; }
	@mkdir -p $(BUILD_DIR)/gls
	@sed 's/^module rp_tm(/module rp_tm_gates(/' $(GLS_NETLIST) > $(BUILD_DIR)/gls/rp_tm_gates.v
	@grep -q '^module rp_tm_gates(' $(BUILD_DIR)/gls/rp_tm_gates.v || \
	  { echo "no module rp_tm in $(GLS_NETLIST)"; exit 1; }
	@$(PYTHON) dv/run_tests.py --sim '$(GLS_RUN)' --tests dv/gls/tests.txt \
	  --known dv/known_issues.txt --logs $(BUILD_DIR)/gls/tests --jobs 2 --timeout $(GLS_TIMEOUT)

# ============================================================================
# Lookup block alone
# ============================================================================
lkp-lint:
	@$(MAKE) --no-print-directory lint LINT_PAIRS='$(addprefix $(LKP_TOP):,$(LKP_BUILDS))'

lkp-elab:
	@$(MAKE) --no-print-directory elab LINT_PAIRS='$(addprefix $(LKP_TOP):,$(LKP_BUILDS))'

lkp-test:
	@$(MAKE) --no-print-directory test TEST_LISTS=$(LKP_TESTS)

lkp-coverage:
	@$(MAKE) --no-print-directory coverage COVERAGE_BLOCKS=lkp

# Capacity study: the default tables built by the table manager, words per RAM
lkp-capacity:
	@mkdir -p $(BUILD_DIR)/capacity
	@$(PYTHON) dv/run_tests.py --sim '$(SIM_RUN)' --tests $(LKP_TESTS) --only lkp_capacity_study \
	  --known dv/lkp/known_issues.txt --logs $(BUILD_DIR)/capacity --jobs 1
	@grep -v '^#' $(BUILD_DIR)/capacity/lkp_capacity_study.log

# Every test of the lookup list under Verilator
lkp-test-verilator:
	@mkdir -p $(BUILD_DIR)/tests-verilator/lkp
	@$(PYTHON) dv/run_tests.py --verilator $(VERILATOR) --verilator-all \
	  --verilator-flags '$(VERILATOR_FLAGS)' --tests $(LKP_TESTS) \
	  --known dv/lkp/known_issues.txt --logs $(BUILD_DIR)/tests-verilator/lkp --jobs $(JOBS)

lkp-synth:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must name the OpenROAD flow scripts folder"; exit 1; }
	@status=0; \
	for build in $(LKP_BUILDS); do \
	  mkdir -p $(BUILD_DIR)/synth/$$build; rm -f $(BUILD_DIR)/synth/$$build/summary.txt; \
	  $(call check,synth $$build,$(BUILD_DIR)/synth/$$build/synth.log,\
	    $(call synth_command,$(LKP_TOP),rtl/$$build.f,syn/rp_tm.sdc,$(BUILD_DIR)/synth/$$build,$(SLOW_LIBS) $(MACRO_LIBS))); \
	  test -f $(BUILD_DIR)/synth/$$build/summary.txt && cat $(BUILD_DIR)/synth/$$build/summary.txt; \
	  $(call slack_check,slack $$build,$(BUILD_DIR)/synth/$$build/summary.txt); \
	done; \
	exit $$status

lkp-synth-units:
	@$(MAKE) --no-print-directory synth-units SYNTH_UNITS='$(LKP_UNITS)' UNIT_LIST=rtl/lkp_default.f

# ============================================================================
# Housekeeping
# ============================================================================
check-tools:
	@status=0; \
	for tool in $(TEAM_TOOLS) $(VERILATOR) $(VERILATOR_COVERAGE) $(SLANG) $(VERIBLE_FORMAT) $(VERIBLE_LINT) $(PYTHON); do \
	  command -v $$tool > /dev/null || { echo "$$tool is not on PATH"; status=1; }; \
	done; \
	exit $$status

clean:
	rm -rf $(BUILD_DIR)
