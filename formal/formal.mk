# SymbiYosys proofs. Each task of a .sby file is a target of its own
# (formal_fifo.ram_depth5), so make -j spreads the tasks over the cores, and a
# proof target (formal_fifo) runs every task and records one result per task,
# like a test target does for its seeds.
FORMAL_DIR := $(ROOT)/formal
SBY ?= sby
FORMAL_TIMEOUT ?= 3600
FORMAL_PROOFS := clock_gate fifo arbiter dma cmd regs collect
FORMAL_TARGETS := $(FORMAL_PROOFS:%=formal_%)
FORMAL_JOBS ?= 4

# The longest tasks start first, so that none of them starts last and holds up
# the end of the run
FORMAL_FIRST := formal_cmd.bmc formal_dma.bmc formal_dma.beats formal_dma.cover

formal_tasks = $(shell sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^$$/d;s/ .*//;p}' $(FORMAL_DIR)/$(1).sby)

.PHONY: formal $(FORMAL_TARGETS)

# A task passes only when sby reports PASS. A counterexample or an unreached
# cover prints FAIL, and an error, an undecided proof or a time-out prints
# "undecided", so the mutant runner counts only the first as a kill.
define formal_rule
formal_$(1): $$(addprefix formal_$(1).,$$(call formal_tasks,$(1)))
$$(addprefix formal_$(1).,$$(call formal_tasks,$(1))): formal_$(1).%: $$(FORMAL_DIR)/$(1).sby
	@mkdir -p $$(abspath $$(BUILD_DIR))/formal $$(RESULTS)/formal_$(1)
	@rm -f $$(RESULTS)/formal_$(1)/$$*.pass $$(RESULTS)/formal_$(1)/$$*.fail
	@work=$$(abspath $$(BUILD_DIR))/formal/$(1)_$$*; \
	log=$$(RESULTS)/formal_$(1)/$$*.log; \
	rm -rf $$$$work; \
	(cd $$(FORMAL_DIR) && timeout $$(FORMAL_TIMEOUT) $$(SBY) -f -d $$$$work $(1).sby $$*) > $$$$log 2>&1 || true; \
	result=$$$$(cut -d' ' -f1 $$$$work/status 2>/dev/null || echo ERROR); \
	if [ "$$$$result" = PASS ]; then \
	  touch $$(RESULTS)/formal_$(1)/$$*.pass; echo "PASS formal_$(1) $$*"; \
	else \
	  if [ "$$$$result" = FAIL ]; then verdict=FAIL; else verdict=undecided; fi; \
	  echo "$$$$verdict formal_$(1) $$*: sby reports $$$$result" | tee -a $$$$log; \
	  touch $$(RESULTS)/formal_$(1)/$$*.fail; exit 1; \
	fi
.PHONY: $$(addprefix formal_$(1).,$$(call formal_tasks,$(1)))
endef

$(foreach p,$(FORMAL_PROOFS),$(eval $(call formal_rule,$(p))))

# A proof target that records nothing counts as one failure
formal:
	@rm -rf $(FORMAL_TARGETS:%=$(RESULTS)/%)
	@$(MAKE) -k -j$(FORMAL_JOBS) $(FORMAL_FIRST) $(FORMAL_TARGETS) || true
	@pass=0; fail=0; \
	for t in $(FORMAL_TARGETS); do \
	  p=$$(find $(RESULTS)/$$t -name '*.pass' 2>/dev/null | wc -l); \
	  f=$$(find $(RESULTS)/$$t -name '*.fail' 2>/dev/null | wc -l); \
	  if [ $$((p + f)) -eq 0 ]; then echo "failed: $$t recorded no result"; f=1; fi; \
	  pass=$$((pass + p)); fail=$$((fail + f)); \
	done; \
	echo "formal: $$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]
