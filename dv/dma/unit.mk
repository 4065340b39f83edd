# DMA unit test against the AXI memory model
DMA_DV_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
DMA_SEED ?= 1
DMA_SRCS := $(RTL)/uv_pkg.sv $(COMMON)/uv_fifo.sv $(COMMON)/uv_arbiter.sv \
            $(COMMON)/uv_ram_pkg.sv $(COMMON)/uv_ram_1r1w.sv $(COMMON)/uv_clock_gate.sv $(COMMON)/uv_request_reg.sv $(RTL)/uv_dma_outbuf.sv $(RTL)/uv_dma_rd.sv \
            $(RTL)/uv_dma_wr.sv $(RTL)/uv_dma.sv $(DV)/env/uv_axi_checker.sv \
            $(DV)/env/uv_axi_mem.sv $(DMA_DV_DIR)/tb_dma.sv

.PHONY: test_dma

$(BUILD_DIR)/dma/Vtb_dma: $(DMA_SRCS) $(COMMON)/uv_assert.svh
	@mkdir -p $(BUILD_DIR)/dma
	$(VERILATOR) $(VL_TEST_FLAGS) -j 4 --timescale 1ns/1ps --top-module tb_dma \
	  --Mdir $(BUILD_DIR)/dma -o Vtb_dma $(DMA_SRCS) $(VL_LAST_FLAGS) > $(BUILD_DIR)/dma/build.log 2>&1 \
	  && $(call sim_cxx,$(BUILD_DIR)/dma,Vtb_dma,) >> $(BUILD_DIR)/dma/build.log 2>&1 \
	  || { tail -n 30 $(BUILD_DIR)/dma/build.log; exit 1; }

SIMULATORS += $(BUILD_DIR)/dma/Vtb_dma

test_dma: $(BUILD_DIR)/dma/Vtb_dma
	@$(call run_sim,dma,$<,$(DMA_SEED),)

UNIT_TESTS += test_dma
