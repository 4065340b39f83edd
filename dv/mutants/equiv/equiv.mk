# Equivalence proofs of surviving mutants
EQUIV_DIR := $(MUTANTS_DIR)/equiv
EQUIV_IDS := $(patsubst $(EQUIV_DIR)/%.sby,%,$(wildcard $(EQUIV_DIR)/m*.sby))
EQUIV_TIMEOUT ?= 900
SBY ?= sby

# Unchanged sources. The mutant runner points this at its pristine copy,
# because the slot's own rtl/ holds the mutant while the proof runs.
MUTANT_EQUIV_RTL ?= $(RTL)

equiv_tasks = $(shell sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^$$/d;s/ .*//;p}' $(EQUIV_DIR)/$(1).sby)

# The mutant copy is made from the table row by the runner's own mutated_text.
# The module gets the row id appended, so that both copies elaborate side by
# side.
define equiv_copy
import re, sys
from pathlib import Path
sys.path.insert(0, sys.argv[1])
import mutants
row_id, rtl, out = sys.argv[3], Path(sys.argv[4]), Path(sys.argv[5])
row = next((row for row in mutants.read_table(sys.argv[2])[0] if row["id"] == row_id), None)
line = mutants.locate(rtl, row) if row else None
if line is None:
    sys.exit(f"error: {row_id} is not in the table or its line is not in {rtl}")
module = Path(row["file"]).stem
text, count = re.subn(rf"^module\s+{module}\b", f"module {module}_{row_id}",
                      mutants.mutated_text(rtl / row["file"], row, line), count=1, flags=re.M)
if count != 1:
    sys.exit(f"error: {row['file']} has no module {module}")
(out / f"{module}_{row_id}.sv").write_text(text)
print(f"{row_id}: {row['file']}:{line} {row['new']}")
endef
export equiv_copy

.PHONY: $(EQUIV_IDS:%=mutant_equiv_%)

# Every task must report PASS. A counterexample, an undecided induction, an
# error or the time-out fails the target.
$(EQUIV_IDS:%=mutant_equiv_%): mutant_equiv_%: $(EQUIV_DIR)/%.sby
	@work=$(abspath $(BUILD_DIR))/mutant_equiv/$*; \
	rm -rf $$work; mkdir -p $$work/src; \
	python3 -B -c "$$equiv_copy" $(abspath $(MUTANTS_DIR)) $(abspath $(MUTANT_TABLE)) $* \
	  $(abspath $(MUTANT_EQUIV_RTL)) $$work/src || exit 1; \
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
