# Mutant draw and run
MUTANTS_DIR := $(DV)/mutants
MUTANT_TABLE ?= $(MUTANTS_DIR)/mutants.tsv
MUTANT_REMOVED ?= $(MUTANTS_DIR)/removed.tsv
MUTANT_SEED := ulva-mutants
MUTANT_JOBS ?= $(shell echo $$(( $$(nproc) / 2 > 0 ? $$(nproc) / 2 : 1 )))
MUTANT_WORK ?= $(BUILD_DIR)/mutants
MUTANT_UNITS ?=
MUTANT_IDS ?=
MUTANT_UNIT_NAMES := $(shell awk -F'\t' '!/^\#/ && $$1 != "unit" {print $$1}' $(MUTANTS_DIR)/units.tsv)
MUTANTS := python3 -B $(MUTANTS_DIR)/mutants.py --root $(ROOT) --table $(MUTANT_TABLE)

# The runner adds these at the end of every simulator build of a mutant, so
# they come after each testbench's own flags
MUTANT_VL_FLAGS ?=
VL_LAST_FLAGS = $(MUTANT_VL_FLAGS)

.PHONY: mutants mutants-known mutants-draw mutants-follow $(MUTANT_UNIT_NAMES:%=mutants-%)

mutants-draw:
	@$(MUTANTS) draw --removed $(MUTANT_REMOVED) --units $(MUTANTS_DIR)/units.tsv --seed $(MUTANT_SEED)

# Rows whose line moved get their new line number
mutants-follow:
	@$(MUTANTS) follow

# Rows whose test is not in make test yet wait, unless chosen with MUTANT_IDS
mutants:
	@$(MUTANTS) run --work $(MUTANT_WORK) --jobs $(MUTANT_JOBS) --units '$(MUTANT_UNITS)' \
	  --ids '$(MUTANT_IDS)' --ci-tests '$(ALL_TESTS) $(FORMAL_TARGETS)'

# Rows whose survival is a known issue, outside CI
mutants-known:
	@$(MUTANTS) run --work $(MUTANT_WORK) --jobs $(MUTANT_JOBS) --known

$(MUTANT_UNIT_NAMES:%=mutants-%): mutants-%:
	@$(MAKE) mutants MUTANT_UNITS=$*

include $(MUTANTS_DIR)/equiv/equiv.mk
