# Alignment array unit test, one simulator per build
ARRAY_DV_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
ARRAY_SEED ?= 1
ARRAY_SRCS := $(RTL)/uv_pkg.sv $(COMMON)/uv_clock_gate.sv $(COMMON)/uv_fifo.sv \
              $(RTL)/uv_array_pe.sv $(RTL)/uv_array_tap.sv $(RTL)/uv_array.sv \
              $(ARRAY_DV_DIR)/tb_array.sv
ARRAY_DEPS := $(ARRAY_SRCS) $(ARRAY_DV_DIR)/array_model.svh $(COMMON)/uv_assert.svh

.PHONY: test_array test_array.protein test_array.nucleotide

# The bench is about 27 MB of C++ per build and simulates for seconds, so it
# is compiled at -O0, which takes less than half the time of -Os.
$(BUILD_DIR)/array_%/Vtb_array: $(ARRAY_DEPS)
	@mkdir -p $(dir $@)
	$(VERILATOR) $(VL_TEST_FLAGS) -j 4 -CFLAGS -O0 --timescale 1ns/1ps --top-module tb_array \
	  -I$(ARRAY_DV_DIR) -GNucleotide=$(BUILD_NUM_$*) --Mdir $(dir $@) -o Vtb_array $(VL_LAST_FLAGS) \
	  $(ARRAY_SRCS) > $(dir $@)build.log 2>&1 \
	  && $(call sim_cxx,$(dir $@),Vtb_array,) >> $(dir $@)build.log 2>&1 \
	  || { tail -n 30 $(dir $@)build.log; exit 1; }

SIMULATORS += $(BUILDS:%=$(BUILD_DIR)/array_%/Vtb_array)

# One target per build (test_array.protein), so each can run alone
test_array: test_array.protein test_array.nucleotide

test_array.protein test_array.nucleotide: test_array.%: $(BUILD_DIR)/array_%/Vtb_array
	@$(call run_sim_in,test_array,$*,$<,$(ARRAY_SEED),)

# The nucleotide run is the longest of make test (300 s of CPU at -O0), so it
# starts first
TEST_FIRST += test_array.nucleotide

UNIT_TESTS += test_array
