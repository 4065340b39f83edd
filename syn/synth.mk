# Synthesis and layout through the OpenROAD flow, outside CI
FLOW_HOME ?= /opt/orfs/flow
ORFS_WORK = $(BUILD_DIR)/orfs
ORFS_MAKE = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(SYN)/config.mk \
  WORK_HOME=$(ORFS_WORK) UV_BUILD=$*

.PHONY: synth $(BUILDS:%=synth-%)

synth: $(BUILDS:%=synth-%)

# Synthesis and the cell area report of one build
$(BUILDS:%=synth-%): synth-%: sources-%
	@test -d $(FLOW_HOME) || { echo "error: no OpenROAD flow at $(FLOW_HOME)"; exit 1; }
	$(ORFS_MAKE) synth
	@report=$(ORFS_WORK)/reports/asap7/uv_swa/$*/synth_stat.txt; \
	test -f $$report || { echo "error: no synthesis report $$report"; exit 1; }; \
	grep -E 'Chip area|cells$$' $$report | sed 's/^/synth $*: /'
