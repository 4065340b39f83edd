# Traceback engine unit test, one simulator per build, three named seeds each
TRACEBACK_DV_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
TRACEBACK_SEEDS := alder birch cedar
TRACEBACK_SRCS := $(DV)/env/uv_apb_if.sv $(DV)/env/uv_tb_pkg.sv $(DV)/env/uv_tb_trace_pkg.sv \
  $(DV)/env/uv_axi_checker.sv $(DV)/env/uv_axi_mem.sv $(TRACEBACK_DV_DIR)/tb_traceback.sv
TRACEBACK_MODEL := $(DV)/model/uv_swa_model.cc $(DV)/model/uv_swa_model_traceback.cc

# The bench's initial block is one coroutine of about 130,000 lines, which
# takes g++ over ten minutes at -O1 and under one without optimization, so
# its file is compiled like the run-once code
TRACEBACK_COLD_LINES := 20000

# The engine's sources come from the build's file list once it is there
traceback_rtl = $(if $(shell grep -s -l '^uv_traceback' $(RTL)/uv_$(1).f),,\
  $(sort $(wildcard $(RTL)/uv_tb_pe*.sv $(RTL)/uv_traceback*.sv)))

.PHONY: traceback_protein traceback_nucleotide traceback_cycles

$(BUILD_DIR)/traceback_%/Vtb_traceback: $(TRACEBACK_SRCS) $(TRACEBACK_MODEL) $(RTL)/uv_%.f \
    $(wildcard $(RTL)/*.sv $(COMMON)/*.sv $(COMMON)/*.svh)
	@mkdir -p $(dir $@)
	$(VERILATOR) $(VL_TEST_FLAGS) -j 4 --timescale 1ns/1ps -Wno-lint -Wno-style --top-module tb_traceback \
	  -GNucleotide=$(BUILD_NUM_$*) -F $(RTL)/uv_$*.f $(call traceback_rtl,$*) -I$(DV)/env \
	  $(TRACEBACK_SRCS) $(TRACEBACK_MODEL) --Mdir $(dir $@) -o Vtb_traceback $(VL_LAST_FLAGS) \
	  > $(dir $@)build.log 2>&1 \
	  && $(call sim_cxx,$(dir $@),Vtb_traceback,OPT_FAST=-O1 OPT_GLOBAL=-O1,$(TRACEBACK_COLD_LINES)) >> $(dir $@)build.log 2>&1 \
	  || { tail -n 30 $(dir $@)build.log; exit 1; }

SIMULATORS += $(BUILDS:%=$(BUILD_DIR)/traceback_%/Vtb_traceback)

# One target per seed (traceback_protein.alder), in order, as for the top-level
# tests. The checksum of the seed name is reduced modulo 2^31 - 1 because
# Verilator refuses simulator seeds from 2^31.
define traceback_test_rule
traceback_$(1): $$(TRACEBACK_SEEDS:%=traceback_$(1).%)
$$(TRACEBACK_SEEDS:%=traceback_$(1).%): traceback_$(1).%: $$(BUILD_DIR)/traceback_$(1)/Vtb_traceback
	@sim_seed=$$$$(( $$$$(printf '%s' $$* | cksum | cut -d' ' -f1) % 2147483647 )); \
	$$(call run_sim_in,traceback_$(1),$$*,$$<,$$$$sim_seed,+seed=$$*)
.PHONY: $$(TRACEBACK_SEEDS:%=traceback_$(1).%)
endef

$(foreach b,protein nucleotide,$(eval $(call traceback_test_rule,$(b))))

# Cycles of 1000 x 1000 protein pairs (near-diagonal, long gaps, the widest
# band and a transcript of more than 512 runs), with the breakdown by phase,
# once with read latency random up to 200 cycles and once with every read at
# 200. The bench fails the run when a pair takes more than 100,000 cycles.
traceback_cycles: $(BUILD_DIR)/traceback_protein/Vtb_traceback
	@status=0; \
	$(call run_sim,cycles,$<,1,+seed=alder +phase=cycles) || status=1; \
	$(call run_sim,cycles_latency_200,$<,1,+seed=alder +phase=cycles +read_latency=200) || status=1; \
	grep 'traceback cycles' $(RESULTS)/$@/cycles.log $(RESULTS)/$@/cycles_latency_200.log; exit $$status

# Bands of 16 windows or more with strips narrower and wider than a window,
# and paths along the band's edge, with every rerun checked against the first
# run's direction words and the rerun cycles against the architecture's bound
traceback_windows: $(BUILD_DIR)/traceback_protein/Vtb_traceback
	@$(call run_sim,windows,$<,1,+seed=alder +phase=windows)

# The longest pair, outside CI and without the time limit of the other runs.
# A smaller pair is given with LONGEST_ROWS and LONGEST_COLS.
LONGEST_ROWS ?= 8192
LONGEST_COLS ?= 65535

traceback_longest: TEST_TIMEOUT = 0
traceback_longest: $(BUILD_DIR)/traceback_protein/Vtb_traceback
	@$(call run_sim,longest_$(LONGEST_ROWS)x$(LONGEST_COLS),$<,1,+seed=alder +phase=longest \
	  +rows=$(LONGEST_ROWS) +cols=$(LONGEST_COLS) +max_cycles=4000000000)

.PHONY: traceback_windows traceback_longest

# Protein pairs kept as files in dv/tests/cases/, one run each
TRACEBACK_FIXTURES := wide_band

$(TRACEBACK_FIXTURES:%=traceback_%): traceback_%: $(BUILD_DIR)/traceback_protein/Vtb_traceback
	@$(call run_sim,$*,$<,1,+seed=$* +phase=fixture +fixture=$(DV)/tests/cases/traceback_$*.txt)

.PHONY: $(TRACEBACK_FIXTURES:%=traceback_%)

UNIT_TESTS += traceback_protein traceback_nucleotide traceback_cycles traceback_windows \
  $(TRACEBACK_FIXTURES:%=traceback_%)
