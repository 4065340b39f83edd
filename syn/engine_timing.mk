# Standard-cell area and slow-corner slack of the traceback engine alone, from
# Yosys and OpenSTA with the settings of the element figures
ENGINE_TIMING_DIR ?= $(BUILD_DIR)/engine_timing
ENGINE_TIMING_MACRO_LIBS = $(foreach m,$(UV_MACROS),$(ELEMENT_AREA_NLDM)/$(m).lib)

.PHONY: engine_timing $(BUILDS:%=engine_timing-%)

engine_timing: $(BUILDS:%=engine_timing-%)

# Every build maps into its own folder, so both can run at once under make -j2
$(BUILDS:%=engine_timing-%): engine_timing-%:
	@test -n "$(FLOW_HOME)" || { echo "engine_timing: FLOW_HOME is not set"; exit 1; }
	@test -n "$(ELEMENT_AREA_PERIOD)" || { echo "engine_timing: no clock period in $(SDC_FILE)"; exit 1; }
	@rm -rf $(ENGINE_TIMING_DIR)/$*
	$(call element_area_unpack,$(ENGINE_TIMING_DIR)/$*)
	@ENGINE_BUILD=$(BUILD_ENUM_$*) ENGINE_SOURCES="$(call filelist_sources,$*)" ENGINE_INCLUDE=$(COMMON) \
	  ENGINE_MACRO_LIBS="$(ENGINE_TIMING_MACRO_LIBS)" $(ELEMENT_AREA_ENV) ELEMENT_OUT=$(ENGINE_TIMING_DIR)/$* \
	  TMPDIR=$(abspath $(ENGINE_TIMING_DIR))/$*/tmp \
	  $(YOSYS) -q -l $(ENGINE_TIMING_DIR)/$*/synth.log -c $(SYN)/engine_timing.tcl \
	    > $(ENGINE_TIMING_DIR)/$*/synth.out 2>&1 \
	    || { tail -n 20 $(ENGINE_TIMING_DIR)/$*/synth.out; echo "engine_timing $*: Yosys failed"; exit 1; }
	@grep -E "^engine_(area|module) " $(ENGINE_TIMING_DIR)/$*/synth.out
	@ENGINE_NETLIST=$(ENGINE_TIMING_DIR)/$*/uv_traceback.v ENGINE_NAME=$* ENGINE_OUT=$(ENGINE_TIMING_DIR)/$* \
	  ENGINE_MACRO_LIBS="$(ENGINE_TIMING_MACRO_LIBS)" ENGINE_SDC=$(SDC_FILE) \
	  $(STA) -no_init -no_splash -exit $(SYN)/engine_sta.tcl > $(ENGINE_TIMING_DIR)/$*/timing.out 2>&1 \
	    || { grep -v '^Warning' $(ENGINE_TIMING_DIR)/$*/timing.out | tail -n 20; echo "engine_timing $*: timing failed"; exit 1; }
	@grep "^engine_timing " $(ENGINE_TIMING_DIR)/$*/timing.out
