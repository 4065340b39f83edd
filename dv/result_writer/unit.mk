# Result writer unit test, with the DMA and the AXI memory model
RESULT_DV_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
RESULT_SEEDS := heron plover
RESULT_SRCS := $(RTL)/uv_pkg.sv $(COMMON)/uv_fifo.sv $(COMMON)/uv_arbiter.sv \
  $(COMMON)/uv_ram_pkg.sv $(COMMON)/uv_ram_1r1w.sv $(COMMON)/uv_clock_gate.sv \
  $(COMMON)/uv_request_reg.sv $(RTL)/uv_dma_outbuf.sv $(RTL)/uv_dma_rd.sv $(RTL)/uv_dma_wr.sv \
  $(RTL)/uv_dma.sv $(RTL)/uv_result_writer.sv $(DV)/env/uv_axi_checker.sv $(DV)/env/uv_axi_mem.sv \
  $(RESULT_DV_DIR)/tb_result_writer.sv

.PHONY: test_result_writer

$(BUILD_DIR)/result_writer/Vtb_result_writer: $(RESULT_SRCS) $(COMMON)/uv_assert.svh
	@mkdir -p $(dir $@)
	$(VERILATOR) $(VL_TEST_FLAGS) -j 4 --timescale 1ns/1ps --top-module tb_result_writer \
	  --Mdir $(dir $@) -o Vtb_result_writer $(RESULT_SRCS) $(VL_LAST_FLAGS) > $(dir $@)build.log 2>&1 \
	  && $(call sim_cxx,$(dir $@),Vtb_result_writer,) >> $(dir $@)build.log 2>&1 \
	  || { tail -n 30 $(dir $@)build.log; exit 1; }

SIMULATORS += $(BUILD_DIR)/result_writer/Vtb_result_writer

define result_test_rule
test_result_writer.$(1): $$(BUILD_DIR)/result_writer/Vtb_result_writer
	@sim_seed=$$$$(( $$$$(printf '%s' $(1) | cksum | cut -d' ' -f1) % 2147483647 )); \
	$$(call run_sim_in,test_result_writer,$(1),$$<,$$$$sim_seed,)
.PHONY: test_result_writer.$(1)
endef

$(foreach s,$(RESULT_SEEDS),$(eval $(call result_test_rule,$(s))))

test_result_writer: $(RESULT_SEEDS:%=test_result_writer.%)

UNIT_TESTS += test_result_writer
