# Top-level testbench: one simulator per build, one make target per test

TOP_SOURCES := $(DV)/env/uv_apb_if.sv $(DV)/env/uv_tb_pkg.sv $(DV)/env/uv_tb_trace_pkg.sv \
  $(DV)/env/uv_axi_checker.sv \
  $(DV)/env/uv_axi_mem.sv $(DV)/env/uv_apb_checker.sv $(DV)/top/uv_tb_top.sv
TOP_MODEL := $(DV)/model/uv_swa_model.cc $(DV)/model/uv_swa_model_traceback.cc
TOP_DEPS := $(TOP_SOURCES) $(TOP_MODEL) $(wildcard $(DV)/top/*.svh) \
  $(wildcard $(RTL)/*.sv $(COMMON)/*.sv $(COMMON)/*.svh)
TOP_VL_FLAGS := -j 4 --output-split-cfuncs 1000 --timescale 1ns/1ps -Wno-lint -Wno-style --top-module uv_tb_top \
  -I$(DV)/top -I$(DV)/env

# The run-once code (constructors, initial settle) is left at -O0, which saves
# a quarter of its compile time.
TOP_CXX_OPT := OPT_FAST=-O1 OPT_GLOBAL=-O1

# Every test runs under three named seeds. The stimulus seed is a hash of the
# test name and the seed name. Verilator's $urandom(seed) reseeds the one
# generator that the memory also draws from, so the memory timing follows the
# seed name too. The simulator seed sets the random initial state.
TOP_SEED_NAMES := first second third
TOP_SEED := 1

$(BUILD_DIR)/top_%/Vuv_tb_top: $(TOP_DEPS) $(RTL)/uv_%.f
	@mkdir -p $(dir $@)
	$(VERILATOR) $(VL_TEST_FLAGS) $(TOP_VL_FLAGS) -GTbBuild=$(BUILD_NUM_$*) -F $(RTL)/uv_$*.f \
	  $(TOP_SOURCES) $(TOP_MODEL) --Mdir $(dir $@) -o Vuv_tb_top $(VL_LAST_FLAGS) > $(dir $@)build.log 2>&1 \
	  && $(call sim_cxx,$(dir $@),Vuv_tb_top,$(TOP_CXX_OPT)) >> $(dir $@)build.log 2>&1 \
	  || { tail -n 30 $(dir $@)build.log; exit 1; }

# The nucleotide model takes longest to generate, so it starts first
SIMULATORS := $(BUILD_DIR)/top_nucleotide/Vuv_tb_top $(BUILD_DIR)/top_protein/Vuv_tb_top $(SIMULATORS)

# Tests that pass or fail on their merits
TOP_TESTS_protein := search corners long_then_short invariants errors abort queues reset throughput \
  long_query throughput_strips strips strips_errors bus_error_clients completion_codes
TOP_TESTS_nucleotide := search corners short_run long_then_short invariants errors abort queues reset \
  throughput long_query throughput_strips throughput_both strips strips_errors bus_error_clients \
  completion_codes

# Packed jobs
TOP_PACKED_TESTS := packed_full packed_lengths packed_single packed_group_end packed_short_run packed_ties \
  packed_traceback_hits packed_traceback_list packed_traceback_errors packed_mixed packed_errors \
  packed_abort packed_bus_error packed_reset packed_load_bus_error packed_load_abort
TOP_TESTS_protein += $(TOP_PACKED_TESTS)
TOP_TESTS_nucleotide += $(TOP_PACKED_TESTS) packed_strands

# Tests that fail on their merits and are left out of make test. The reduced
# packed throughput run misses 0.92 on the costs of a pass that do not grow
# with the database (README, Known issues).
TOP_KNOWN_FAIL_protein := packed_throughput
TOP_KNOWN_FAIL_nucleotide := packed_throughput

# Traceback tests
TOP_TRACEBACK_TESTS := traceback_hits traceback_list traceback_errors traceback_abort \
  traceback_band traceback_limit traceback_then_search traceback_abort_search traceback_bus_error \
  traceback_band_latency
TOP_TESTS_protein += $(TOP_TRACEBACK_TESTS)
TOP_TESTS_nucleotide += $(filter-out $(TOP_KNOWN_FAIL_nucleotide),$(TOP_TRACEBACK_TESTS))

# Tests at the sizes of the design review's failing cases
TOP_REVIEW_TESTS := traceback_many
TOP_TESTS_protein += $(TOP_REVIEW_TESTS)
TOP_TESTS_nucleotide += $(TOP_REVIEW_TESTS)

# Tests of the staircase band, its checkpoints and the scratch need
TOP_CHECKPOINT_TESTS := traceback_staircase traceback_checkpoints traceback_checkpoint_abort \
  traceback_checkpoint_write_errors traceback_checkpoint_read_errors traceback_scratch_need \
  traceback_long_transcript
TOP_TESTS_protein += $(TOP_CHECKPOINT_TESTS)
TOP_TESTS_nucleotide += $(TOP_CHECKPOINT_TESTS)

# Tests written for corners that coverage found unreached
TOP_CLOSURE_TESTS := write_order address_carry
TOP_TESTS_protein += $(TOP_CLOSURE_TESTS)
TOP_TESTS_nucleotide += $(TOP_CLOSURE_TESTS)

# Aborts while records pass to the result writer, swept over the record writes
TOP_ABORT_RECORD_TESTS := traceback_abort_records abort_hit_records
TOP_TESTS_protein += $(TOP_ABORT_RECORD_TESTS)
TOP_TESTS_nucleotide += $(TOP_ABORT_RECORD_TESTS)

# A nucleotide trial takes about 7,000 cycles, so that build sweeps fewer points
TOP_ARGS_nucleotide_traceback_abort_records := +sweep_near=40 +sweep_spread=3

# Register port timing
TOP_APB_TESTS := apb_timing
TOP_TESTS_protein += $(TOP_APB_TESTS)
TOP_TESTS_nucleotide += $(TOP_APB_TESTS)

# Each seed is a target of its own (top_protein_search.first), so make -j
# spreads the seeds of a long test over the cores. The seeds run in order and
# stop at the first failure unless make runs with -k, as make test does.
define top_test_rule
top_$(1)_$(2): $$(TOP_SEED_NAMES:%=top_$(1)_$(2).%)
$$(TOP_SEED_NAMES:%=top_$(1)_$(2).%): top_$(1)_$(2).%: $$(BUILD_DIR)/top_$(1)/Vuv_tb_top
	@$$(call run_sim_in,top_$(1)_$(2),$(1)_$(2)_$$*,$$<,$$(TOP_SEED),+test=$(1)_$(2) +seed_name=$$* $$(TOP_ARGS_$(1)_$(2)))
.PHONY: top_$(1)_$(2) $$(TOP_SEED_NAMES:%=top_$(1)_$(2).%)
endef

$(foreach b,protein nucleotide,$(foreach t,$(TOP_TESTS_$(b)) $(TOP_KNOWN_FAIL_$(b)),\
  $(eval $(call top_test_rule,$(b),$(t)))))

TOP_TESTS += $(foreach b,protein nucleotide,$(addprefix top_$(b)_,$(TOP_TESTS_$(b))))
TOP_TESTS_KNOWN_FAIL += $(foreach b,protein nucleotide,$(addprefix top_$(b)_,$(TOP_KNOWN_FAIL_$(b))))

# One test from other random initial states, one target per simulator seed
# (top_protein_initial_state.5)
TOP_INIT_SEEDS := 3 5 9

define top_init_rule
top_$(1)_initial_state: $$(TOP_INIT_SEEDS:%=top_$(1)_initial_state.%)
$$(TOP_INIT_SEEDS:%=top_$(1)_initial_state.%): top_$(1)_initial_state.%: $$(BUILD_DIR)/top_$(1)/Vuv_tb_top
	@$$(call run_sim_in,top_$(1)_initial_state,$(1)_queues_init_$$*,$$<,$$*,+test=$(1)_queues +seed_name=first)
.PHONY: top_$(1)_initial_state $$(TOP_INIT_SEEDS:%=top_$(1)_initial_state.%)
endef

$(foreach b,protein nucleotide,$(eval $(call top_init_rule,$(b))))
TOP_TESTS += top_protein_initial_state top_nucleotide_initial_state

# The longest runs, longest first, which make test starts right after the mutant
# table's tests and ahead of every other seed, so that none of them starts late
# and holds up the end of the run. A nucleotide run takes 4 to 11 times the CPU
# of the protein run of the same test (traceback_hits 339 s against 31 s), and
# the reversed test list already puts every other nucleotide test ahead of the
# protein ones.
TOP_SLOW_TESTS := traceback_hits traceback_many traceback_then_search throughput_strips throughput_both strips \
  bus_error_clients \
  traceback_abort_search traceback_bus_error traceback_list traceback_abort_records abort_hit_records
TEST_FIRST += $(foreach t,$(TOP_SLOW_TESTS),$(TOP_SEED_NAMES:%=top_nucleotide_$(t).%)) \
  $(TOP_INIT_SEEDS:%=top_nucleotide_initial_state.%)

top_known_fail: $(TOP_TESTS_KNOWN_FAIL)
.PHONY: top_known_fail

# Long runs outside CI, on the first seed only: the longest query against the
# longest sequence, and the throughput figure on 2,000 sequences per length
TOP_LONG_TIMEOUT := 43200
TOP_THROUGHPUT_LENGTHS := 100 400 1000

define top_limits_rule
top_$(1)_limits: TEST_TIMEOUT := $$(TOP_LONG_TIMEOUT)
top_$(1)_limits: $$(BUILD_DIR)/top_$(1)/Vuv_tb_top
	@$$(call run_sim,$(1)_limits_first,$$<,$$(TOP_SEED),+test=$(1)_limits +seed_name=first)
.PHONY: top_$(1)_limits
endef

define top_throughput_rule
top_$(1)_throughput_full_$(2): TEST_TIMEOUT := $$(TOP_LONG_TIMEOUT)
top_$(1)_throughput_full_$(2): $$(BUILD_DIR)/top_$(1)/Vuv_tb_top
	@$$(call run_sim,$(1)_throughput_full_$(2)_first,$$<,$$(TOP_SEED),+test=$(1)_throughput_strips +seed_name=first +throughput_length=$(2) +throughput_count=2000)
	@grep '^throughput ' $$(RESULTS)/$$@/$(1)_throughput_full_$(2)_first.log
.PHONY: top_$(1)_throughput_full_$(2)
endef

$(foreach b,protein nucleotide,$(eval $(call top_limits_rule,$(b))) \
  $(foreach l,$(TOP_THROUGHPUT_LENGTHS),$(eval $(call top_throughput_rule,$(b),$(l)))))

# The same on both strands, nucleotide only
define top_throughput_both_rule
top_nucleotide_throughput_both_full_$(1): TEST_TIMEOUT := $$(TOP_LONG_TIMEOUT)
top_nucleotide_throughput_both_full_$(1): $$(BUILD_DIR)/top_nucleotide/Vuv_tb_top
	@$$(call run_sim,nucleotide_throughput_both_full_$(1)_first,$$<,$$(TOP_SEED),+test=nucleotide_throughput_both +seed_name=first +throughput_length=$(1) +throughput_count=2000)
	@grep '^throughput ' $$(RESULTS)/$$@/nucleotide_throughput_both_full_$(1)_first.log
.PHONY: top_nucleotide_throughput_both_full_$(1)
endef

$(foreach l,$(TOP_THROUGHPUT_LENGTHS),$(eval $(call top_throughput_both_rule,$(l))))

# Packed jobs of eight queries of G residues on 2,000 sequences per length,
# each run with a typical threshold and with threshold 1 in one simulation
define top_packed_throughput_rule
top_$(1)_packed_throughput$(3)_full_$(2): TEST_TIMEOUT := $$(TOP_LONG_TIMEOUT)
top_$(1)_packed_throughput$(3)_full_$(2): $$(BUILD_DIR)/top_$(1)/Vuv_tb_top
	@$$(call run_sim,$(1)_packed_throughput$(3)_full_$(2)_first,$$<,$$(TOP_SEED),+test=$(1)_packed_throughput +seed_name=first +throughput_length=$(2) +throughput_count=2000 $(4))
	@grep '^throughput ' $$(RESULTS)/$$@/$(1)_packed_throughput$(3)_full_$(2)_first.log
.PHONY: top_$(1)_packed_throughput$(3)_full_$(2)
endef

$(foreach b,protein nucleotide,$(foreach l,$(TOP_THROUGHPUT_LENGTHS),\
  $(eval $(call top_packed_throughput_rule,$(b),$(l),,))))
$(foreach l,$(TOP_THROUGHPUT_LENGTHS),\
  $(eval $(call top_packed_throughput_rule,nucleotide,$(l),_both,+throughput_both)))

# The protein search use case of the requirements, outside CI: a 300-residue
# query against 3,000 sequences, and the same job with its top-64 list traced
top_protein_usecase top_protein_usecase_traceback: TEST_TIMEOUT := $(TOP_LONG_TIMEOUT)
top_protein_usecase: $(BUILD_DIR)/top_protein/Vuv_tb_top
	@$(call run_sim,protein_usecase_first,$<,$(TOP_SEED),+test=protein_usecase +seed_name=first)
top_protein_usecase_traceback: $(BUILD_DIR)/top_protein/Vuv_tb_top
	@$(call run_sim,protein_usecase_traceback_first,$<,$(TOP_SEED),+test=protein_usecase +seed_name=first +usecase_traceback)
.PHONY: top_protein_usecase top_protein_usecase_traceback

# Reference model against a full-matrix evaluation
CXX ?= g++

MODEL_CHECK_SOURCES := $(DV)/model/uv_swa_model_check.cc $(DV)/model/uv_swa_model_check_traceback.cc \
  $(DV)/model/uv_swa_model_check_packed.cc

$(BUILD_DIR)/top_model/uv_swa_model_check: $(TOP_MODEL) $(MODEL_CHECK_SOURCES)
	@mkdir -p $(dir $@)
	$(CXX) -O2 -o $@ $(MODEL_CHECK_SOURCES) $(TOP_MODEL)

SIMULATORS += $(BUILD_DIR)/top_model/uv_swa_model_check

top_model_check: $(BUILD_DIR)/top_model/uv_swa_model_check
	@$(call run_sim,model_check,$<,$(TOP_SEED),)
.PHONY: top_model_check

TOP_TESTS += top_model_check

include $(DV)/coverage.mk
