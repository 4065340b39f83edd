# Alignment array unit test, one simulator per build
ARRAY_DV_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
ARRAY_SEED ?= 1
ARRAY_SRCS := $(RTL)/uv_pkg.sv $(COMMON)/uv_clock_gate.sv $(RTL)/uv_array_pe.sv \
              $(RTL)/uv_array.sv $(ARRAY_DV_DIR)/tb_array.sv
ARRAY_DEPS := $(ARRAY_SRCS) $(ARRAY_DV_DIR)/array_model.svh $(COMMON)/uv_assert.svh

.PHONY: test_array

$(BUILD_DIR)/array_%/Vtb_array: $(ARRAY_DEPS)
	@mkdir -p $(dir $@)
	$(VERILATOR) $(VL_TEST_FLAGS) -j 4 --timescale 1ns/1ps --top-module tb_array \
	  -I$(ARRAY_DV_DIR) -GNucleotide=$(BUILD_NUM_$*) --Mdir $(dir $@) -o Vtb_array \
	  $(ARRAY_SRCS) > $(dir $@)build.log 2>&1 \
	  || { tail -n 30 $(dir $@)build.log; exit 1; }

# Both builds run even when the first one fails
test_array: $(BUILD_DIR)/array_protein/Vtb_array $(BUILD_DIR)/array_nucleotide/Vtb_array
	@status=0; \
	{ $(call run_sim,protein,$(BUILD_DIR)/array_protein/Vtb_array,$(ARRAY_SEED),); } || status=1; \
	{ $(call run_sim,nucleotide,$(BUILD_DIR)/array_nucleotide/Vtb_array,$(ARRAY_SEED),); } || status=1; \
	exit $$status

UNIT_TESTS += test_array
