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

coverage_units = $(sort $(foreach b,$(BUILDS),$(patsubst $(ROOT)/%,%,$(call filelist_sources,$(b)))))

# Every test must have run, every run that passed must have left its data, and
# no run may fail
coverage:
	@rm -rf $(COVERAGE_BUILD_DIR)/results $(COVERAGE_REPORT)
	@mkdir -p $(COVERAGE_REPORT)
	@$(MAKE) -k COVERAGE=1 BUILD_DIR=$(COVERAGE_BUILD_DIR) $(COVERAGE_TESTS) || true
	@results=$(COVERAGE_BUILD_DIR)/results; status=0; \
	for f in $$(find $$results -name '*.fail' | sort); do echo "error: failed run $${f#$$results/}"; status=1; done; \
	for t in $(COVERAGE_TESTS); do \
	  [ -n "$$(find $$results/$${t%%.*} \( -name '*.pass' -o -name '*.fail' \) 2>/dev/null)" ] \
	    || { echo "error: no run of $$t, its simulator may not have built"; status=1; }; \
	done; \
	for p in $$(find $$results -name '*.pass' | sort); do \
	  [ -s "$${p%.pass}.dat" ] || { echo "error: no coverage data for $${p#$$results/}"; status=1; }; \
	done; \
	dats=$$(find $$results -name '*.dat' | sort); \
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

.PHONY: coverage
