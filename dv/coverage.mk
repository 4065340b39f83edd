# Coverage of every test of make test, both builds

COVERAGE ?= 0
COVERAGE_BUILD_DIR ?= $(BUILD_DIR)/coverage
COVERAGE_TESTS ?= $(filter-out top_model_check,$(ALL_TESTS))
COVERAGE_REPORT := $(COVERAGE_BUILD_DIR)/report
COVERAGE_TARGET := 90

# With COVERAGE=1 every simulator is built with line, branch and covergroup
# points, and each run writes its data next to its log.
ifeq ($(COVERAGE),1)
define coverage_newline


endef
VL_TEST_FLAGS += --coverage-line --coverage-user
$(eval define run_sim_plain$(coverage_newline)$(value run_sim_in)$(coverage_newline)endef)
run_sim_in = $(call run_sim_plain,$(1),$(2),$(3),$(4),$(5) +verilator+coverage+file+$(RESULTS)/$(1)/$(2).dat)
endif

# A simulator is built again when the setting changes, because a plain binary
# would pass its tests and leave no data for the report
COVERAGE_SETTING := $(BUILD_DIR)/coverage.setting

$(filter-out %/uv_swa_model_check,$(SIMULATORS)): $(COVERAGE_SETTING)

$(COVERAGE_SETTING): coverage-setting-check
	@mkdir -p $(@D)
	@[ "$$(cat $@ 2> /dev/null)" = "$(COVERAGE)" ] || echo $(COVERAGE) > $@

.PHONY: coverage-setting-check

coverage_units = $(sort $(foreach b,$(BUILDS),$(patsubst $(ROOT)/%,%,$(call filelist_sources,$(b)))))

# The report reads the results folder of a run of the tests with COVERAGE=1,
# by default that of make test in the same build folder (CI runs make test
# COVERAGE=1 and then this). Every test must have run, every run that passed
# must have left its data, and no run may fail.
COVERAGE_RESULTS ?= $(RESULTS)

coverage-report:
	@rm -rf $(COVERAGE_REPORT)
	@mkdir -p $(COVERAGE_REPORT)
	@results=$(COVERAGE_RESULTS); status=0; dats=; \
	for t in $(COVERAGE_TESTS); do \
	  folder=$$results/$${t%%.*}; \
	  [ -n "$$(find $$folder \( -name '*.pass' -o -name '*.fail' \) 2>/dev/null)" ] \
	    || { echo "error: no run of $$t, its simulator may not have built"; status=1; continue; }; \
	  for f in $$(find $$folder -name '*.fail' | sort); do echo "error: failed run $${f#$$results/}"; status=1; done; \
	  for p in $$(find $$folder -name '*.pass' | sort); do \
	    if [ -s "$${p%.pass}.dat" ]; then dats="$$dats $${p%.pass}.dat"; \
	    else echo "error: no coverage data for $${p#$$results/}, its simulator may not be a COVERAGE=1 build"; status=1; fi; \
	  done; \
	done; \
	[ -n "$$dats" ] || { echo "error: no coverage data in $$results"; exit 1; }; \
	verilator_coverage --write $(COVERAGE_REPORT)/merged.dat $$dats > $(COVERAGE_REPORT)/merge.log 2>&1 \
	  || { cat $(COVERAGE_REPORT)/merge.log; exit 1; }; \
	verilator_coverage --annotate $(COVERAGE_REPORT)/annotated --annotate-min 1 \
	  $(COVERAGE_REPORT)/merged.dat > $(COVERAGE_REPORT)/annotate.log 2>&1 \
	  || { cat $(COVERAGE_REPORT)/annotate.log; exit 1; }; \
	python3 -B $(DV)/coverage/report.py --root $(ROOT) --data $(COVERAGE_REPORT)/merged.dat \
	  --exclusions $(DV)/coverage/exclusions.tsv --covergroups $(DV)/top/uv_tb_coverage.svh \
	  --target $(COVERAGE_TARGET) --missed $(COVERAGE_REPORT)/missed.txt --units $(coverage_units) \
	  | tee $(COVERAGE_REPORT)/report.txt \
	  || status=1; \
	echo "coverage: report $(COVERAGE_REPORT)/report.txt, points not hit $(COVERAGE_REPORT)/missed.txt,"; \
	echo "  annotated sources $(COVERAGE_REPORT)/annotated"; \
	exit $$status

# The tests in a build folder of their own, then the report on their results
coverage:
	@rm -rf $(COVERAGE_BUILD_DIR)/results
	@$(MAKE) -k COVERAGE=1 BUILD_DIR=$(COVERAGE_BUILD_DIR) $(COVERAGE_TESTS) || true
	@$(MAKE) coverage-report COVERAGE_RESULTS=$(COVERAGE_BUILD_DIR)/results

.PHONY: coverage coverage-report
