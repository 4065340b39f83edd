# Placement of the full builds and layout of partitions, outside CI

# Element counts of the routed reduced arrays. The protein array of 32
# elements synthesizes to 41,342 cells (make synth-protein-small), and the
# nucleotide one of 64 came to about 25,000 when it was routed.
LAYOUT_SMALL_PES_protein ?= 32
LAYOUT_SMALL_PES_nucleotide ?= 64
LAYOUT_THREADS ?= 4
LAYOUT_ARRAY := u_array

# Partitions routed at full size, smallest first, each with the unit it lays
# out. The traceback sweep has no element count of its own (the engine's 32
# elements are a package constant), so it is routed at full size.
LAYOUT_PARTITIONS := control engine stream sweep
LAYOUT_UNIT_control := control
LAYOUT_UNIT_engine := engine
LAYOUT_UNIT_stream := stream
LAYOUT_UNIT_sweep := uv_traceback_sweep

# The traceback engine synthesized whole, with its units kept, for the
# budgets of the ports between the sweep and the rest of the engine
LAYOUT_ENGINE := uv_traceback

#   $(call layout_make,<build>[,<unit>[,<elements>]])
layout_make = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(SYN)/config.mk WORK_HOME=$(ORFS_WORK) \
  NUM_CORES=$(LAYOUT_THREADS) UV_BUILD=$(1) $(if $(2),UV_UNIT=$(2)) $(if $(3),UV_PES=$(3))
layout_variant = $(1)$(if $(2),_$(2:uv_%=%))$(if $(3),_pes$(3))
layout_logs = $(ORFS_WORK)/logs/asap7/uv_swa/$(call layout_variant,$(1),$(2),$(3))
layout_reports = $(ORFS_WORK)/reports/asap7/uv_swa/$(call layout_variant,$(1),$(2),$(3))

LAYOUT_ROUTED = $(foreach build,$(BUILDS),pnr-$(build)-small $(LAYOUT_PARTITIONS:%=pnr-$(build)-%))

.PHONY: pnr $(BUILDS:%=pnr-%) $(LAYOUT_ROUTED) $(BUILDS:%=place-%) $(BUILDS:%=layout-report-%) \
  $(LAYOUT_ROUTED:pnr-%=layout-report-%) $(LAYOUT_ROUTED:pnr-%=synth-%) $(BUILDS:%=synth-%-traceback)

# Full build: floorplan, macro placement, placement and repair at the slow
# corner only, then the flow's timing repair after placement
# (3_6_place_repair_timing), whose result gives the figures. Peak memory and
# run time of the stages come from time -v. The setup margin turns off the
# timing repair before placement. It ran at about 50 iterations a minute
# through 7,033 failing endpoints of the protein build, most of them reset
# pins whose nets are only buffered in placement.
LAYOUT_PLACE_ARGS := CORNERS=WC SETUP_SLACK_MARGIN=-100000
$(BUILDS:%=place-%): place-%: sources-%
	@test -d $(FLOW_HOME) || { echo "error: no OpenROAD flow at $(FLOW_HOME)"; exit 1; }
	$(call layout_make,$*) synth
	@mkdir -p $(call layout_logs,$*)
	/usr/bin/time -v -o $(call layout_logs,$*)/place_time.txt \
	  $(call layout_make,$*) $(LAYOUT_PLACE_ARGS) place
	/usr/bin/time -v -o $(call layout_logs,$*)/repair_time.txt \
	  $(call layout_make,$*) $(LAYOUT_PLACE_ARGS) place_repair_timing
	$(call layout_make,$*) $(LAYOUT_PLACE_ARGS) UV_STAGE=3_6_place_repair_timing UV_SDC=3_place \
	  UV_ARRAY=$(LAYOUT_ARRAY) RUN_SCRIPT=$(SYN)/unit_report.tcl RUN_LOG_NAME_STEM=3_units run
	@$(MAKE) layout-report-$*

# Every routed partition of both builds, one after another, because each
# takes most of the machine's memory
pnr:
	@status=0; \
	for target in $(LAYOUT_ROUTED); do \
	  $(MAKE) $$target || { echo "pnr: $$target failed"; status=1; }; \
	done; \
	exit $$status

$(BUILDS:%=pnr-%): pnr-%:
	@status=0; \
	for target in $(filter pnr-$*-%,$(LAYOUT_ROUTED)); do \
	  $(MAKE) $$target || { echo "pnr: $$target failed"; status=1; }; \
	done; \
	exit $$status

# One partition through clock trees, routing and the final reports at both
# corners, then its figures
#   $(call layout_route,<build>,<unit>,<elements>,<array instance>,<report target>)
define layout_route
@test -d $(FLOW_HOME) || { echo "error: no OpenROAD flow at $(FLOW_HOME)"; exit 1; }
$(call layout_make,$(1),$(2),$(3)) synth
@mkdir -p $(call layout_logs,$(1),$(2),$(3))
/usr/bin/time -v -o $(call layout_logs,$(1),$(2),$(3))/pnr_time.txt \
  $(call layout_make,$(1),$(2),$(3)) finish
$(call layout_make,$(1),$(2),$(3)) UV_STAGE=6_final UV_ARRAY=$(4) \
  RUN_SCRIPT=$(SYN)/unit_report.tcl RUN_LOG_NAME_STEM=6_units run
@$(MAKE) $(5)
endef

# The reduced array is laid out alone, so it has no array instance
$(BUILDS:%=pnr-%-small): pnr-%-small: sources-%
	$(call layout_route,$*,uv_array,$(LAYOUT_SMALL_PES_$*),,layout-report-$*-small)

# Synthesis alone of a layout run, with the cell count of its top
#   $(call layout_synth,<build>,<unit>[,<elements>])
define layout_synth
@test -d $(FLOW_HOME) || { echo "error: no OpenROAD flow at $(FLOW_HOME)"; exit 1; }
$(call layout_make,$(1),$(2),$(3)) synth
@report=$(call layout_reports,$(1),$(2),$(3))/synth_stat.txt; \
test -f $$report || { echo "error: no synthesis report $$report"; exit 1; }; \
cells=$$(grep -E '^ +[0-9]+ +\S+ cells$$' $$report | tail -n 1 | awk '{ print $$1 }'); \
test -n "$$cells" || { echo "error: no cell count in $$report"; exit 1; }; \
echo "synth $(call layout_variant,$(1),$(2),$(3)): $$cells cells"
endef

$(BUILDS:%=synth-%-small): synth-%-small: sources-%
	$(call layout_synth,$*,uv_array,$(LAYOUT_SMALL_PES_$*))

$(BUILDS:%=synth-%-traceback): synth-%-traceback: sources-%
	$(call layout_synth,$*,$(LAYOUT_ENGINE))

$(BUILDS:%=layout-report-%-small): layout-report-%-small:
	@python3 $(SYN)/layout_report.py route $(call layout_reports,$*,uv_array,$(LAYOUT_SMALL_PES_$*)) \
	  $(call layout_logs,$*,uv_array,$(LAYOUT_SMALL_PES_$*))

# Routing, synthesis alone and the figures of every full-size partition. The
# partitions hold no array.
define layout_partition
$(BUILDS:%=pnr-%-$(1)): pnr-%-$(1): sources-%
	$$(call layout_route,$$*,$(LAYOUT_UNIT_$(1)),,-,layout-report-$$*-$(1))

$(BUILDS:%=synth-%-$(1)): synth-%-$(1): sources-%
	$$(call layout_synth,$$*,$(LAYOUT_UNIT_$(1)))

$(BUILDS:%=layout-report-%-$(1)): layout-report-%-$(1):
	@python3 $(SYN)/layout_report.py partition $$(call layout_reports,$$*,$(LAYOUT_UNIT_$(1))) \
	  $$(call layout_logs,$$*,$(LAYOUT_UNIT_$(1)))
endef

$(foreach partition,$(LAYOUT_PARTITIONS),$(eval $(call layout_partition,$(partition))))

# Figures from the reports of a finished placement
$(BUILDS:%=layout-report-%): layout-report-%:
	@python3 $(SYN)/layout_report.py place $(call layout_reports,$*) $(call layout_logs,$*)
