# Hit filter unit test, every record against a sorted reference per query
HIT_DV_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
HIT_SEEDS := dulse wrack
HIT_SRCS := $(RTL)/uv_pkg.sv $(COMMON)/uv_ram_pkg.sv $(COMMON)/uv_ram_1p.sv \
  $(COMMON)/uv_clock_gate.sv $(RTL)/uv_hit_filter.sv $(HIT_DV_DIR)/tb_hit_filter.sv

.PHONY: test_hit_filter

$(BUILD_DIR)/hit_filter/Vtb_hit_filter: $(HIT_SRCS) $(COMMON)/uv_assert.svh
	@mkdir -p $(dir $@)
	$(VERILATOR) $(VL_TEST_FLAGS) -j 4 --timescale 1ns/1ps --top-module tb_hit_filter \
	  --Mdir $(dir $@) -o Vtb_hit_filter $(HIT_SRCS) $(VL_LAST_FLAGS) > $(dir $@)build.log 2>&1 \
	  && $(call sim_cxx,$(dir $@),Vtb_hit_filter,) >> $(dir $@)build.log 2>&1 \
	  || { tail -n 30 $(dir $@)build.log; exit 1; }

SIMULATORS += $(BUILD_DIR)/hit_filter/Vtb_hit_filter

define hit_test_rule
test_hit_filter.$(1): $$(BUILD_DIR)/hit_filter/Vtb_hit_filter
	@sim_seed=$$$$(( $$$$(printf '%s' $(1) | cksum | cut -d' ' -f1) % 2147483647 )); \
	$$(call run_sim_in,test_hit_filter,$(1),$$<,$$$$sim_seed,)
.PHONY: test_hit_filter.$(1)
endef

$(foreach s,$(HIT_SEEDS),$(eval $(call hit_test_rule,$(s))))

test_hit_filter: $(HIT_SEEDS:%=test_hit_filter.%)

UNIT_TESTS += test_hit_filter
