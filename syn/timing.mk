# Timing and unit area of a synthesized netlist
STA ?= sta
TIMING_DIR = $(BUILD_DIR)/timing
TIMING_PATHS ?= 30
AREA_SHARE_MIN := 65

# Slow-corner standard cells and the macros the wrappers may pick
TIMING_NLDM = $(FLOW_HOME)/platforms/asap7/lib/NLDM
TIMING_LIBS = $(addprefix $(TIMING_NLDM)/asap7sc7p5t_, \
    AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
    OA_RVT_SS_nldm_211120.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz \
    SEQ_RVT_SS_nldm_220123.lib) \
  $(foreach m,$(UV_MACROS),$(TIMING_NLDM)/$(m).lib)

# Fast-corner cells for hold, with the same macros, which have one corner only
TIMING_FAST_LIBS = $(addprefix $(TIMING_NLDM)/asap7sc7p5t_, \
    AO_RVT_FF_nldm_211120.lib.gz INVBUF_RVT_FF_nldm_220122.lib.gz \
    OA_RVT_FF_nldm_211120.lib.gz SIMPLE_RVT_FF_nldm_211120.lib.gz \
    SEQ_RVT_FF_nldm_220123.lib) \
  $(foreach m,$(UV_MACROS),$(TIMING_NLDM)/$(m).lib)

synth_netlist = $(ORFS_WORK)/results/asap7/uv_swa/$(1)/1_2_yosys.v

.PHONY: timing area port-budgets $(BUILDS:%=timing-%) $(BUILDS:%=area-%) $(BUILDS:%=port-budgets-%)

timing: $(BUILDS:%=timing-%)

area: $(BUILDS:%=area-%)

# A report counts only if every section is there. Negative setup slack fails.
$(BUILDS:%=timing-%): timing-%:
	@test -f $(call synth_netlist,$*) || { echo "timing $*: no netlist $(call synth_netlist,$*), run make synth-$*"; exit 1; }
	@mkdir -p $(TIMING_DIR)
	@echo "timing $*: $(STA) on $(call synth_netlist,$*)"
	@TIMING_NETLIST=$(call synth_netlist,$*) TIMING_SDC=$(SYN)/constraint.sdc \
	  TIMING_LIBS="$(TIMING_LIBS)" TIMING_TOP=$(TOP) TIMING_PATHS=$(TIMING_PATHS) \
	  $(STA) -no_splash -no_init -exit $(SYN)/timing.tcl > $(TIMING_DIR)/$*.log 2>&1 \
	  || { grep -v '^Warning' $(TIMING_DIR)/$*.log | tail -n 20; echo "timing $*: sta failed, log $(TIMING_DIR)/$*.log"; exit 1; }
	@grep -v '^Warning 1212' $(TIMING_DIR)/$*.log > $(TIMING_DIR)/$*.rpt
	@for section in '== Setup summary' '^worst setup slack ' '^total negative slack ' \
	    '== Worst endpoints' '== Worst paths' 'slack \((MET|VIOLATED)\)' '== End'; do \
	  grep -q -E "$$section" $(TIMING_DIR)/$*.rpt \
	    || { echo "timing $*: report $(TIMING_DIR)/$*.rpt lacks '$$section'"; exit 1; }; \
	done
	@grep -E '^(worst setup slack|total negative slack|failing endpoints|worst hold slack)' \
	  $(TIMING_DIR)/$*.rpt | sed 's/^/timing $*: /'
	@sed -n '/== Worst endpoints/,/^$$/p' $(TIMING_DIR)/$*.rpt | sed -n '4,13p'
	@awk '/^worst setup slack / { exit ($$4 < 0) }' $(TIMING_DIR)/$*.rpt \
	  || { echo "timing $*: setup violated, report $(TIMING_DIR)/$*.rpt"; exit 1; }

$(BUILDS:%=area-%): area-%:
	@test -f $(call synth_netlist,$*) || { echo "area $*: no netlist $(call synth_netlist,$*), run make synth-$*"; exit 1; }
	@mkdir -p $(TIMING_DIR)
	@status=0; \
	  AREA_NETLIST=$(call synth_netlist,$*) AREA_LIBS="$(TIMING_LIBS)" AREA_TOP=$(TOP) \
	  AREA_ARRAY=u_array AREA_SHARE_MIN=$(AREA_SHARE_MIN) \
	  $(STA) -no_splash -no_init -exit $(SYN)/area.tcl > $(TIMING_DIR)/$*.area.log 2>&1 \
	  || status=$$?; \
	  grep -v '^Warning' $(TIMING_DIR)/$*.area.log > $(TIMING_DIR)/$*.area.rpt; \
	  grep '^area: error' $(TIMING_DIR)/$*.area.rpt || true; \
	  sed -n '/== Unit area/,/== End/{/^==/d;/^$$/d;s/^/area $*: /;p}' $(TIMING_DIR)/$*.area.rpt; \
	  for section in '== Unit area' '^total ' '^array share ' '== End'; do \
	    grep -q -E "$$section" $(TIMING_DIR)/$*.area.rpt \
	      || { echo "area $*: report $(TIMING_DIR)/$*.area.rpt lacks '$$section'"; exit 1; }; \
	  done; \
	  exit $$status

# Arrival and need at the ports of the partitions, checked against the
# partition table of the constraints: the units of the top on the full
# netlist, whose units are kept as modules, and the sweep on the traceback
# engine's own netlist, because the full netlist flattens the engine. Each
# netlist is measured at the slow corner for setup and at the fast one for
# hold (the -hold reports).
BUDGET_INSTANCES := $(UV_STREAM_UNITS) $(UV_CONTROL_UNITS) u_array u_traceback
budget_report = $(TIMING_DIR)/$(1).budget.rpt
budget_reports = $(foreach build,$(BUILDS),$(foreach name,$(1),$(call budget_report,$(build)$(name:.=))))

#   $(call port_budget,<report name>,<netlist>,<top>,<instances>,<corner>,<environment>)
define port_budget
mkdir -p $(TIMING_DIR); \
status=0; \
BUDGET_INSTANCES="$(4)" TIMING_NETLIST=$(2) TIMING_SDC=$(SYN)/constraint.sdc \
  TIMING_LIBS="$(if $(filter fast,$(5)),$(TIMING_FAST_LIBS),$(TIMING_LIBS))" BUDGET_CORNER=$(5) \
  TIMING_TOP=$(3) $(6) \
  $(STA) -no_splash -no_init -exit $(SYN)/port_budget.tcl > $(TIMING_DIR)/$(1).budget.log 2>&1 \
  || status=$$?; \
grep -v '^Warning' $(TIMING_DIR)/$(1).budget.log > $(call budget_report,$(1)); \
grep -E '^(timing: error|budget: )' $(call budget_report,$(1)) | sed 's/^/port-budgets $(1): /'; \
for section in $(patsubst %,'== Ports of %',$(4)) '== Partition table' \
    $(if $(filter fast,$(5)),'== Hold sums' '^budget: worst hold sum ') '== End'; do \
  grep -q "$$section" $(call budget_report,$(1)) \
    || { echo "port-budgets $(1): report $(call budget_report,$(1)) lacks '$$section'"; exit 1; }; \
done; \
exit $$status
endef

.PHONY: port-budgets-update
BUDGET_FULL := $(BUILDS:%=port-budgets-%) $(BUILDS:%=port-budgets-%-hold)
BUDGET_ENGINE := $(BUILDS:%=port-budgets-%-engine) $(BUILDS:%=port-budgets-%-engine-hold)
.PHONY: $(BUDGET_FULL) $(BUDGET_ENGINE)

port-budgets: $(BUDGET_FULL) $(BUDGET_ENGINE)

# The stem of each rule is the report name, such as protein-engine-hold.
budget_build = $(patsubst %-engine,%,$(1:-hold=))
budget_corner = $(if $(filter %-hold,$(1)),fast,slow)
full_netlist = $(call synth_netlist,$(call budget_build,$(1)))
engine_netlist = $(call synth_netlist,$(call budget_build,$(1))_traceback)

$(BUDGET_FULL): port-budgets-%:
	@test -f $(call full_netlist,$*) || { echo "port-budgets $*: no netlist $(call full_netlist,$*), run make synth-$(call budget_build,$*)"; exit 1; }
	@$(call port_budget,$*,$(call full_netlist,$*),$(TOP),$(BUDGET_INSTANCES),$(call budget_corner,$*))

$(BUDGET_ENGINE): port-budgets-%:
	@test -f $(call engine_netlist,$*) || { echo "port-budgets $*: no netlist $(call engine_netlist,$*), run make synth-$(call budget_build,$*)-traceback"; exit 1; }
	@$(call port_budget,$*,$(call engine_netlist,$*),uv_traceback,u_sweep,$(call budget_corner,$*),BUDGET_TOP=u_traceback TIMING_RESET_SYNC=0)

# The partition table written afresh from the measurements of make
# port-budgets, which fail while the table is short. The engine's netlist
# can only be read once the table has a row for every port of the engine,
# so the rows of the full netlists are written first.
port-budgets-update:
	@$(MAKE) -k $(BUDGET_FULL) || true
	@python3 $(SYN)/port_table.py $(SYN)/constraint.sdc $(call budget_reports,. -hold)
	@$(MAKE) -k $(BUDGET_ENGINE) || true
	@python3 $(SYN)/port_table.py $(SYN)/constraint.sdc $(call budget_reports,. -hold -engine -engine-hold)
