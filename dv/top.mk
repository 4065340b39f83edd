# Top-level testbench: one simulator per build, one make target per test

TOP_SOURCES := $(DV)/env/uv_apb_if.sv $(DV)/env/uv_tb_pkg.sv $(DV)/env/uv_tb_trace_pkg.sv \
  $(DV)/env/uv_axi_checker.sv \
  $(DV)/env/uv_axi_mem.sv $(DV)/env/uv_apb_checker.sv $(DV)/top/uv_tb_top.sv
TOP_MODEL := $(DV)/model/uv_swa_model.cc $(DV)/model/uv_swa_model_traceback.cc
TOP_DEPS := $(TOP_SOURCES) $(TOP_MODEL) $(wildcard $(DV)/top/*.svh) \
  $(wildcard $(RTL)/*.sv $(COMMON)/*.sv $(COMMON)/*.svh)
TOP_VL_FLAGS := -j 4 --output-split-cfuncs 1000 --timescale 1ns/1ps -Wno-lint -Wno-style --top-module uv_tb_top \
  -I$(DV)/top -I$(DV)/env -CFLAGS -O1

# The stimulus seed comes from the test name; this one sets the initial state
TOP_SEED := 1

$(BUILD_DIR)/top_%/Vuv_tb_top: $(TOP_DEPS) $(RTL)/uv_%.f
	@mkdir -p $(dir $@)
	$(VERILATOR) $(VL_TEST_FLAGS) $(TOP_VL_FLAGS) -GTbBuild=$(BUILD_NUM_$*) -F $(RTL)/uv_$*.f \
	  $(TOP_SOURCES) $(TOP_MODEL) --Mdir $(dir $@) -o Vuv_tb_top > $(dir $@)build.log 2>&1 \
	  || { tail -n 30 $(dir $@)build.log; exit 1; }

# Tests that pass or fail on their merits
TOP_TESTS_protein := search corners long_then_short invariants errors abort queues reset throughput
TOP_TESTS_nucleotide := search corners short_run long_then_short invariants errors abort queues reset \
  throughput

# Tests that need queries longer than P, which run in strips
TOP_KNOWN_FAIL_protein := long_query throughput_strips
TOP_KNOWN_FAIL_nucleotide := long_query throughput_strips

# Traceback tests. The known failures are in the test plan.
TOP_TESTS_protein += traceback_hits traceback_list traceback_errors
TOP_KNOWN_FAIL_protein += traceback_abort
TOP_KNOWN_FAIL_nucleotide += traceback_hits traceback_list traceback_errors traceback_abort

define top_test_rule
top_$(1)_$(2): $$(BUILD_DIR)/top_$(1)/Vuv_tb_top
	@$$(call run_sim,$(1)_$(2),$$<,$$(TOP_SEED),+test=$(1)_$(2))
.PHONY: top_$(1)_$(2)
endef

$(foreach b,protein nucleotide,$(foreach t,$(TOP_TESTS_$(b)) $(TOP_KNOWN_FAIL_$(b)),\
  $(eval $(call top_test_rule,$(b),$(t)))))

TOP_TESTS += $(foreach b,protein nucleotide,$(addprefix top_$(b)_,$(TOP_TESTS_$(b))))
TOP_TESTS_KNOWN_FAIL += $(foreach b,protein nucleotide,$(addprefix top_$(b)_,$(TOP_KNOWN_FAIL_$(b))))

top_known_fail: $(TOP_TESTS_KNOWN_FAIL)
.PHONY: top_known_fail

# Reference model against a full-matrix evaluation
CXX ?= g++

MODEL_CHECK_SOURCES := $(DV)/model/uv_swa_model_check.cc $(DV)/model/uv_swa_model_check_traceback.cc

$(BUILD_DIR)/top_model/uv_swa_model_check: $(TOP_MODEL) $(MODEL_CHECK_SOURCES)
	@mkdir -p $(dir $@)
	$(CXX) -O2 -o $@ $(MODEL_CHECK_SOURCES) $(TOP_MODEL)

top_model_check: $(BUILD_DIR)/top_model/uv_swa_model_check
	@$(call run_sim,model_check,$<,$(TOP_SEED),)
.PHONY: top_model_check

TOP_TESTS += top_model_check
