# Equivalence proofs of surviving mutants
EQUIV_DIR := $(MUTANTS_DIR)/equiv
EQUIV_IDS := $(patsubst $(EQUIV_DIR)/%.sby,%,$(wildcard $(EQUIV_DIR)/m*.sby))
EQUIV_TIMEOUT ?= 900
SBY ?= sby

# Unchanged sources. The mutant runner points this at its pristine copy,
# because the slot's own rtl/ holds the mutant while the proof runs.
MUTANT_EQUIV_RTL ?= $(RTL)

# Deliberate test bug for showing that a miter can fail. A patch given here is
# applied to the mutant's copy alone, in its own folder, and CI never sets it.
MUTANT_EQUIV_PLANT ?=
equiv_work = $(abspath $(BUILD_DIR))/mutant_equiv/$(if $(MUTANT_EQUIV_PLANT),planted/$(basename $(notdir $(MUTANT_EQUIV_PLANT))),$(1))

equiv_tasks = $(shell sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^$$/d;s/ .*//;p}' $(EQUIV_DIR)/$(1).sby)

.PHONY: $(EQUIV_IDS:%=mutant_equiv_%)

# Every task must report PASS. A counterexample, an undecided induction, an
# error or the time-out fails the target.
$(EQUIV_IDS:%=mutant_equiv_%): mutant_equiv_%: $(EQUIV_DIR)/%.sby
	@work=$(call equiv_work,$*); \
	rm -rf $$work; mkdir -p $$work/src; \
	$(MUTANTS) equiv-copy --id $* --rtl $(abspath $(MUTANT_EQUIV_RTL)) --out $$work/src || exit 1; \
	$(if $(MUTANT_EQUIV_PLANT),patch -d $$work/src -p1 < $(abspath $(MUTANT_EQUIV_PLANT)) || exit 1;) \
	tasks='$(call equiv_tasks,$*)'; \
	[ -n "$$tasks" ] || { echo "FAIL mutant_equiv_$*: $*.sby has no tasks"; exit 1; }; \
	failed=0; \
	for task in $$tasks; do \
	  (cd $(EQUIV_DIR) && EQUIV_RTL=$(abspath $(MUTANT_EQUIV_RTL)) EQUIV_MUTANT=$$work/src \
	    timeout $(EQUIV_TIMEOUT) $(SBY) -f -d $$work/$$task $*.sby $$task) > $$work/$$task.log 2>&1 || true; \
	  result=$$(cut -d' ' -f1 $$work/$$task/status 2>/dev/null || echo ERROR); \
	  seconds=$$(cut -d' ' -f3 $$work/$$task/status 2>/dev/null || true); \
	  echo "$$result mutant_equiv_$* $$task ($${seconds:-?} s, log $$work/$$task.log)"; \
	  [ "$$result" = PASS ] || failed=1; \
	done; \
	exit $$failed
