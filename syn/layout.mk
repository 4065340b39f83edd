# Placement of the full builds and layout of reduced builds, outside CI

# Element counts of the routed reduced builds. The protein array of 32
# elements synthesizes to 32,249 cells, and the nucleotide one of 64 to about
# 25,000.
LAYOUT_SMALL_PES_protein ?= 32
LAYOUT_SMALL_PES_nucleotide ?= 64
LAYOUT_THREADS ?= 4
LAYOUT_ARRAY := u_array

layout_make = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(SYN)/config.mk WORK_HOME=$(ORFS_WORK) \
  NUM_CORES=$(LAYOUT_THREADS) UV_BUILD=$(1) $(if $(2),UV_UNIT=uv_array UV_PES=$(2))
layout_variant = $(1)$(if $(2),_array_pes$(2))
layout_logs = $(ORFS_WORK)/logs/asap7/uv_swa/$(call layout_variant,$(1),$(2))
layout_reports = $(ORFS_WORK)/reports/asap7/uv_swa/$(call layout_variant,$(1),$(2))

.PHONY: $(BUILDS:%=place-%) $(BUILDS:%=pnr-%-small) $(BUILDS:%=layout-report-%) \
  $(BUILDS:%=layout-report-%-small)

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

# Reduced array through clock trees, routing and the final reports at both
# corners. The array is laid out alone, so it has no array instance.
$(BUILDS:%=pnr-%-small): pnr-%-small: sources-%
	@test -d $(FLOW_HOME) || { echo "error: no OpenROAD flow at $(FLOW_HOME)"; exit 1; }
	$(call layout_make,$*,$(LAYOUT_SMALL_PES_$*)) synth
	@mkdir -p $(call layout_logs,$*,$(LAYOUT_SMALL_PES_$*))
	/usr/bin/time -v -o $(call layout_logs,$*,$(LAYOUT_SMALL_PES_$*))/pnr_time.txt \
	  $(call layout_make,$*,$(LAYOUT_SMALL_PES_$*)) finish
	$(call layout_make,$*,$(LAYOUT_SMALL_PES_$*)) UV_STAGE=6_final UV_ARRAY= \
	  RUN_SCRIPT=$(SYN)/unit_report.tcl RUN_LOG_NAME_STEM=6_units run
	@$(MAKE) layout-report-$*-small

# Figures from the reports of a finished run
$(BUILDS:%=layout-report-%): layout-report-%:
	@python3 $(SYN)/layout_report.py place $(call layout_reports,$*) $(call layout_logs,$*)

$(BUILDS:%=layout-report-%-small): layout-report-%-small:
	@python3 $(SYN)/layout_report.py route $(call layout_reports,$*,$(LAYOUT_SMALL_PES_$*)) \
	  $(call layout_logs,$*,$(LAYOUT_SMALL_PES_$*))
