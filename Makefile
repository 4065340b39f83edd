# Ulva-SWA lint, elaboration and tests

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help
.DELETE_ON_ERROR:
MAKEFLAGS += --no-builtin-rules --no-print-directory

ROOT := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
BUILD_DIR ?= $(ROOT)/build
RTL := $(ROOT)/rtl
COMMON := $(RTL)/common
DV := $(ROOT)/dv
SYN := $(ROOT)/syn
LINT := $(ROOT)/lint

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
VERIBLE_FORMAT ?= verible-verilog-format

# Builds and the value of parameter Build for each tool. Verilator takes
# the enum as a number on the command line, slang only by name.
BUILDS := protein nucleotide
BUILD_NUM_protein := 0
BUILD_NUM_nucleotide := 1
BUILD_ENUM_protein := uv_pkg::BUILD_PROTEIN
BUILD_ENUM_nucleotide := uv_pkg::BUILD_NUCLEOTIDE
TOP := uv_swa_top

# Source list of a build, and its files
filelist = $(RTL)/uv_$(1).f
filelist_sources = $(addprefix $(RTL)/,$(shell sed -e 's@//.*@@' -e '/^\s*[-+]/d' $(call filelist,$(1))))

# Simulation flags for unit and top-level testbenches. Each generated C++ file
# is compiled on its own (--output-groups 0), so make -j spreads one model over
# every core and a one-line change recompiles few files.
VL_TEST_FLAGS := --cc --exe --main --timing --assert -Wno-fatal \
  --x-assign unique --x-initial unique -O2 --output-groups 0 \
  -I$(COMMON) -I$(RTL)

# C++ of a simulator, in a sub-make that takes its compilers from the job slots
# of make -j, so all simulators together run at most one compiler per slot (up
# to 0.6 GB each). Without a job server it has SIM_BUILD_JOBS of its own.
# ccache needs the sloppiness settings to cache the precompiled headers, and
# its depend mode spares a preprocessor run on every miss.
# A generated file that holds a coroutine longer than the given number of lines
# is compiled like the run-once code, without optimization and with that
# code's precompiled header.
#   $(call sim_cxx,<folder>,<prefix>,<make variables>[,<lines>])
SIM_BUILD_JOBS ?= 4
SIM_CCACHE ?= $(shell command -v ccache 2> /dev/null)
sim_cxx = $(if $(4),$(call sim_cold,$(1),$(2),$(4)) &&) \
  CCACHE_DEPEND=1 CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime \
  $(MAKE) $(if $(findstring --jobserver,$(MAKEFLAGS)),,-j$(SIM_BUILD_JOBS)) -C $(1) -f $(2).mk \
  $(if $(4),-f cold.mk) $(if $(SIM_CCACHE),OBJCACHE=ccache) $(3)
sim_cold = awk '/^VlCoroutine .*\{$$/ { start = FNR } /^}$$/ && start { if (FNR - start > $(3)) print FILENAME; start = 0 }' \
  $$(ls $(1)$(2)*.cpp | grep -v __Slow) | sort -u | while read -r file; do \
  object=$$(basename $${file%.cpp}).o; \
  printf '%s: override OPT_FAST := $$(OPT_SLOW)\n%s: VK_PCH_I_FAST = $$(VK_PCH_I_SLOW)\n%s: %s\n' \
    $$object $$object $$object $(2)__pch.h.slow.gch; \
  done > $(1)cold.mk

# Every simulator binary that make test runs, longest build first
SIMULATORS :=

# Every simulation is killed after this many seconds
TEST_TIMEOUT ?= 1800

RESULTS := $(BUILD_DIR)/results

# Run a simulation binary with a seed and record the outcome in the results
# folder of a test target. A run passes only when the binary exits with status
# 0 and prints no error. Use inside a recipe, with the current target's folder:
#   $(call run_sim,<run name>,<binary>,<seed>,<plusargs>)
# or with the folder of the test that a seed target belongs to:
#   $(call run_sim_in,<test>,<run name>,<binary>,<seed>,<plusargs>)
define run_sim_in
mkdir -p $(RESULTS)/$(1); \
rm -f $(RESULTS)/$(1)/$(2).pass $(RESULTS)/$(1)/$(2).fail; \
if timeout $(TEST_TIMEOUT) $(3) +verilator+seed+$(4) +verilator+rand+reset+2 $(5) \
    > $(RESULTS)/$(1)/$(2).log 2>&1 \
    && ! grep -q -E '^(%Error|%Fatal|\[[0-9]+\] %Error)' $(RESULTS)/$(1)/$(2).log; then \
  touch $(RESULTS)/$(1)/$(2).pass; \
  echo "PASS $(1) $(2) (seed $(4))"; \
else \
  touch $(RESULTS)/$(1)/$(2).fail; \
  echo "FAIL $(1) $(2) (seed $(4)), log $(RESULTS)/$(1)/$(2).log"; \
  tail -n 20 $(RESULTS)/$(1)/$(2).log; \
  false; \
fi
endef

run_sim = $(call run_sim_in,$@,$(1),$(2),$(3),$(4))

UNIT_TESTS :=
TOP_TESTS :=
TEST_FIRST :=
-include $(sort $(wildcard $(DV)/*/unit.mk))
-include $(DV)/top.mk
-include $(sort $(wildcard $(SYN)/*.mk))
include $(DV)/mutants/mutants.mk
-include $(ROOT)/formal/formal.mk

ALL_TESTS = $(UNIT_TESTS) $(TOP_TESTS)

.PHONY: help lint elab simulators test format-check clean sources $(ALL_TESTS:%=done-%)
.PHONY: $(BUILDS:%=lint-%) $(BUILDS:%=lint-verilator-%) $(BUILDS:%=lint-slang-%)
.PHONY: $(BUILDS:%=elab-%) $(BUILDS:%=sources-%)

help:
	@echo "targets: lint elab simulators test format-check clean"
	@echo "  mutants-follow, mutants, mutants-known, mutants-<unit> for one unit of: $(MUTANT_UNIT_NAMES)"
	@echo "  mutant_equiv_<id> for the equivalence proof of one surviving mutant of: $(EQUIV_IDS)"
	@echo "  formal, formal_<proof> for one proof of: $(FORMAL_PROOFS)"
	@echo "  coverage (COVERAGE_TESTS to choose the tests), coverage-report on the results of make test COVERAGE=1"
	@echo "  outside CI: synth-<build>, area-<build>, timing-<build>, element_area,"
	@echo "    engine_timing[-<build>],"
	@echo "    place-<build>, pnr, pnr-<build>[-<partition>], synth-<build>-<partition>,"
	@echo "    synth-<build>-traceback, port-budgets, port-budgets-update,"
	@echo "    layout-report-<build>[-<partition>] for a partition of: small $(LAYOUT_PARTITIONS),"
	@echo "    netlist-sim-<build>,"
	@echo "    netlist-bench-<build>, top_<build>_limits, top_<build>_throughput_full_<length>,"
	@echo "    top_nucleotide_throughput_both_full_<length>,"
	@echo "    top_protein_usecase[_traceback], traceback_longest"
	@echo "  lint-<build>, elab-<build> for one build of: $(BUILDS)"
	@echo "  tests: $(strip $(ALL_TESTS))"
	@echo "  <test>.<seed> for one seed of a test, for example top_protein_search.first"

# Source lists
sources: $(BUILDS:%=sources-%)

$(BUILDS:%=sources-%): sources-%:
	@test -f $(call filelist,$*) || { echo "error: missing file list $(call filelist,$*)"; exit 1; }
	@missing=0; \
	for f in $(call filelist_sources,$*); do \
	  if [ ! -f "$$f" ]; then echo "error: $(notdir $(call filelist,$*)) lists a missing file: $${f#$(ROOT)/}"; missing=1; fi; \
	done; \
	exit $$missing

# Lint
VL_LINT_FLAGS := --lint-only -Wall --quiet-stats $(LINT)/verilator.vlt
SLANG_LINT_FLAGS := -f $(LINT)/slang.f

lint: $(BUILDS:%=lint-%) format-check

$(BUILDS:%=lint-%): lint-%: lint-verilator-% lint-slang-%

$(BUILDS:%=lint-verilator-%): lint-verilator-%: sources-%
	@echo "lint $*: verilator"
	@cd $(ROOT) && $(VERILATOR) $(VL_LINT_FLAGS) -F rtl/uv_$*.f \
	  --top-module $(TOP) -GBuild=$(BUILD_NUM_$*)

$(BUILDS:%=lint-slang-%): lint-slang-%: sources-%
	@echo "lint $*: slang"
	@cd $(ROOT) && $(SLANG) $(SLANG_LINT_FLAGS) -F rtl/uv_$*.f \
	  --top $(TOP) -G Build=$(BUILD_ENUM_$*)

# Elaboration checks
elab: $(BUILDS:%=elab-%)

$(BUILDS:%=elab-%): elab-%: sources-%
	@mkdir -p $(BUILD_DIR)/elab
	@echo "elab $*: yosys"
	@ELAB_ROOT=$(ROOT) ELAB_FILELIST=$(call filelist,$*) ELAB_TOP=$(TOP) \
	  ELAB_BUILD=$(BUILD_ENUM_$*) ELAB_OUT=$(BUILD_DIR)/elab/$* \
	  $(YOSYS) -q -l $(BUILD_DIR)/elab/$*.log -c $(SYN)/elab.tcl \
	  || { echo "elab $*: failed, log $(BUILD_DIR)/elab/$*.log"; exit 1; }

# Simulators alone, which CI builds before the tests and the mutants start
simulators: $(SIMULATORS)

# Tests run in reverse order of the list, which puts the long nucleotide runs
# ahead of the short ones when make -j picks seeds. The seeds in TEST_FIRST,
# the longest runs, go ahead of all of them.
reverse = $(if $(1),$(call reverse,$(wordlist 2,$(words $(1)),$(1))) $(firstword $(1)))

# Tests. A test target records each simulation run with run_sim in its own
# folder under $(RESULTS), and a marker shows that the target completed. A
# target that records no run counts as one run, passed only if it completed.
# A target that fails without recording a failed run counts one failure more.
# The mutant runner takes these runs as its baselines while they come in, from
# the list of tests, each run's log and result and the end marker.
test:
	@rm -rf $(RESULTS)
	@mkdir -p $(RESULTS)
	@echo $(COVERAGE) > $(RESULTS)/coverage
	@echo $(ALL_TESTS) > $(RESULTS)/tests
	@$(MAKE) -k $(TEST_FIRST) $(call reverse,$(ALL_TESTS:%=done-%)) || true
	@touch $(RESULTS)/finished
	@pass=0; fail=0; \
	for t in $(ALL_TESTS); do \
	  mkdir -p $(RESULTS)/$$t; \
	  p=$$(find $(RESULTS)/$$t -name '*.pass' | wc -l); \
	  f=$$(find $(RESULTS)/$$t -name '*.fail' | wc -l); \
	  for r in $$(find $(RESULTS)/$$t -name '*.fail' | sort); do \
	    echo "failed: $${r#$(RESULTS)/}"; \
	  done; \
	  if [ ! -f $(RESULTS)/$$t.done ]; then \
	    if [ $$f -eq 0 ]; then echo "failed: $$t did not complete"; f=1; fi; \
	  elif [ $$((p + f)) -eq 0 ]; then \
	    p=1; \
	  fi; \
	  pass=$$((pass + p)); fail=$$((fail + f)); \
	done; \
	if [ -z "$(strip $(ALL_TESTS))" ]; then echo "error: no tests defined"; fail=1; fi; \
	echo "test: $$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

$(ALL_TESTS:%=done-%): done-%: %
	@mkdir -p $(RESULTS)
	@touch $(RESULTS)/$*.done

# Verible formatting of every RTL, testbench, proof and netlist bench file
FORMAT_SOURCES = $(sort $(wildcard $(RTL)/*.sv $(COMMON)/*.sv $(COMMON)/*.svh \
  $(DV)/*/*.sv $(DV)/*/*.svh $(DV)/mutants/equiv/*.sv $(DV)/mutants/equiv/*.svh $(ROOT)/formal/*.sv $(SYN)/*.sv))

format-check:
	@command -v $(VERIBLE_FORMAT) > /dev/null || { echo "error: $(VERIBLE_FORMAT) is not on PATH"; exit 1; }
	@status=0; \
	for f in $(FORMAT_SOURCES); do \
	  $(VERIBLE_FORMAT) --verify $$f > /dev/null 2>&1 || { echo "needs formatting: $${f#$(ROOT)/}"; status=1; }; \
	done; \
	exit $$status

clean:
	rm -rf $(BUILD_DIR)
