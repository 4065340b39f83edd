# Mutant runs
MUTANTS_DIR := $(DV)/mutants
MUTANT_TABLE ?= $(MUTANTS_DIR)/mutants.tsv
MUTANT_JOBS ?= $(shell echo $$(( $$(nproc) / 2 > 0 ? $$(nproc) / 2 : 1 )))
MUTANT_WORK ?= $(BUILD_DIR)/mutants
MUTANT_UNITS ?=
MUTANT_IDS ?=
MUTANT_BASELINE ?=
MUTANT_UNIT_NAMES := $(shell awk -F'\t' '!/^\#/ && $$1 != "unit" {print $$1}' $(MUTANTS_DIR)/units.tsv)
MUTANTS := python3 -B $(MUTANTS_DIR)/mutants.py --root $(ROOT) --table $(MUTANT_TABLE)

# The runner adds these at the end of every simulator build of a mutant, so
# they come after each testbench's own flags
MUTANT_VL_FLAGS ?=
VL_LAST_FLAGS = $(MUTANT_VL_FLAGS)

.PHONY: mutants mutants-known mutants-follow mutants-draw $(MUTANT_UNIT_NAMES:%=mutants-%)

# New rows on the given files of rtl/, MUTANT_COUNT per unit with half in
# control logic, only on lines changed since MUTANT_SINCE when it is set. A file
# may name its lines (uv_regs.sv:270-290). The seed is recorded in the table.
MUTANT_SEED ?=
MUTANT_FILES ?=
MUTANT_SINCE ?=
MUTANT_COUNT ?= 2

mutants-draw:
	@$(MUTANTS) draw --removed $(MUTANTS_DIR)/removed.tsv --units $(MUTANTS_DIR)/units.tsv \
	  --seed '$(MUTANT_SEED)' --since '$(MUTANT_SINCE)' --count $(MUTANT_COUNT) $(MUTANT_FILES)

# Rows whose line moved get their new line number
mutants-follow:
	@$(MUTANTS) follow

# Rows whose test is not in make test yet wait, unless chosen with MUTANT_IDS.
# MUTANT_BASELINE names the results folder of a make test of the same tree, whose
# passed tests then need no baseline run of their own (CI runs both side by side).
# The copies build with the same COVERAGE setting as that make test, so they find
# its objects in the compiler cache. Their coverage data is not merged.
mutants:
	@$(MUTANTS) run --work $(MUTANT_WORK) --jobs $(MUTANT_JOBS) --units '$(MUTANT_UNITS)' \
	  --ids '$(MUTANT_IDS)' --ci-tests '$(ALL_TESTS) $(FORMAL_TARGETS)' --coverage $(COVERAGE) \
	  $(if $(MUTANT_BASELINE),--baseline $(MUTANT_BASELINE))

# The runner's make of one mutant runs one target at a time, so the seeds run in
# order and stop at the first failure. The C++ sub-make of its simulator still
# takes job slots from the job server.
ifdef MUTANT_SERIAL
.NOTPARALLEL:
endif

# The table's tests go first in make test, the long nucleotide ones ahead, so
# that their rows can start early
MUTANT_TESTS := $(sort $(shell awk -F'\t' '!/^\#/ && $$1 != "id" && $$10 !~ /^known:/ {print $$9}' $(MUTANT_TABLE) 2> /dev/null))
TEST_FIRST := $(foreach t,$(filter top_nucleotide_%,$(MUTANT_TESTS)) $(filter-out top_nucleotide_%,$(MUTANT_TESTS)),\
  $(if $(filter $(firstword $(subst ., ,$(t))),$(UNIT_TESTS) $(TOP_TESTS)),$(t))) $(TEST_FIRST)

# Rows whose survival is a known issue, outside CI
mutants-known:
	@$(MUTANTS) run --work $(MUTANT_WORK) --jobs $(MUTANT_JOBS) --known

$(MUTANT_UNIT_NAMES:%=mutants-%): mutants-%:
	@$(MAKE) mutants MUTANT_UNITS=$*

include $(MUTANTS_DIR)/equiv/equiv.mk
