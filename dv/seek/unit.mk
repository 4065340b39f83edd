# Strip walk of the traceback engine against the band of the specification
SEEK_DV_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
SEEK_SEEDS := alder birch
SEEK_SRCS := $(RTL)/uv_pkg.sv $(RTL)/uv_traceback_seek.sv $(SEEK_DV_DIR)/tb_traceback_seek.sv

.PHONY: traceback_seek

$(BUILD_DIR)/traceback_seek/Vtb_traceback_seek: $(SEEK_SRCS) $(COMMON)/uv_assert.svh
	@mkdir -p $(dir $@)
	$(VERILATOR) $(VL_TEST_FLAGS) -j 4 --timescale 1ns/1ps --top-module tb_traceback_seek \
	  --Mdir $(dir $@) -o Vtb_traceback_seek $(SEEK_SRCS) $(VL_LAST_FLAGS) > $(dir $@)build.log 2>&1 \
	  && $(call sim_cxx,$(dir $@),Vtb_traceback_seek,) >> $(dir $@)build.log 2>&1 \
	  || { tail -n 30 $(dir $@)build.log; exit 1; }

SIMULATORS += $(BUILD_DIR)/traceback_seek/Vtb_traceback_seek

define seek_test_rule
traceback_seek.$(1): $$(BUILD_DIR)/traceback_seek/Vtb_traceback_seek
	@sim_seed=$$$$(( $$$$(printf '%s' $(1) | cksum | cut -d' ' -f1) % 2147483647 )); \
	$$(call run_sim_in,traceback_seek,$(1),$$<,$$$$sim_seed,)
.PHONY: traceback_seek.$(1)
endef

$(foreach s,$(SEEK_SEEDS),$(eval $(call seek_test_rule,$(s))))

traceback_seek: $(SEEK_SEEDS:%=traceback_seek.%)

UNIT_TESTS += traceback_seek
