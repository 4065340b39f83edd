# Netlist simulation in Icarus of a synthesized netlist, outside CI
IVERILOG ?= iverilog
VVP ?= vvp
CXX ?= g++
NETLIST_SIM_DIR = $(BUILD_DIR)/netlist_sim
NETLIST_SIM_TIMEOUT ?= 14400
NETLIST_CELLS = $(FLOW_HOME)/platforms/asap7/verilog/stdcell

# The netlist of a build, by default the full-size synthesis of make synth-<build>
netlist_sim_netlist = $(if $(NETLIST_SIM_NETLIST),$(NETLIST_SIM_NETLIST),$(ORFS_WORK)/results/asap7/uv_swa/$(1)/1_2_yosys.v)

.PHONY: $(BUILDS:%=netlist-sim-%) $(BUILDS:%=netlist-bench-%)

# Macro models. Every macro name of the flow configuration gets a shell
# module over the parameterized model of its kind, with the depth and width
# taken from the name (fakeram7_64x21 is 64 words of 21 bits).
NETLIST_MODELS = $(SYN)/uv_fakeram_model.sv $(SYN)/uv_fakeregfile_model.sv
NETLIST_SHELLS = $(NETLIST_SIM_DIR)/macro_shells.sv

netlist_shell_ram = printf '%s\n' \
  'module $(1) (' '  input clk,' '  input ce_in,' '  input we_in,' \
  '  input [$(3)-1:0] addr_in,' '  input [$(4)-1:0] wd_in,' '  output [$(4)-1:0] rd_out' ');' \
  '  uv_fakeram_model \#(.Width($(4)), .Depth($(2)), .AddrW($(3))) u_model (.*);' 'endmodule'
netlist_shell_regfile = printf '%s\n' \
  'module $(1) (' '  input rclk,' '  input ren_in,' '  input [$(3)-1:0] raddr_in,' \
  '  output [$(4)-1:0] rdata_out,' '  input wclk,' '  input wen_in,' \
  '  input [$(3)-1:0] waddr_in,' '  input [$(4)-1:0] wdata_in,' '  input [$(4)-1:0] wmask_in' ');' \
  '  uv_fakeregfile_model \#(.Width($(4)), .Depth($(2)), .AddrW($(3))) u_model (.*);' 'endmodule'
netlist_depth = $(firstword $(subst x, ,$(lastword $(subst _, ,$(1)))))
netlist_width = $(lastword $(subst x, ,$(lastword $(subst _, ,$(1)))))
netlist_addr_bits = $(shell n=0; while [ $$((1 << n)) -lt $(1) ]; do n=$$((n + 1)); done; echo $$n)
netlist_shell = $(call netlist_shell_$(if $(filter fakeregfile_%,$(1)),regfile,ram),$(1),$(call \
  netlist_depth,$(1)),$(call netlist_addr_bits,$(call netlist_depth,$(1))),$(call netlist_width,$(1)))

$(NETLIST_SHELLS): $(SYN)/config.mk $(SYN)/netlist_sim.mk
	@mkdir -p $(dir $@)
	@{ $(foreach m,$(UV_MACROS),$(call netlist_shell,$(m));) } > $@

$(NETLIST_SIM_DIR)/netlist_job: $(SYN)/netlist_job.cc $(DV)/model/uv_swa_model.cc \
  $(DV)/model/uv_swa_model_traceback.cc
	@mkdir -p $(dir $@)
	$(CXX) -O1 -std=c++17 -o $@ $^

$(NETLIST_SIM_DIR)/%/memory.hex: $(NETLIST_SIM_DIR)/netlist_job
	@mkdir -p $(dir $@)
	$< $* $@ $(dir $@)expected.hex

# The bench on the RTL in Verilator, to tell a bench fault from a netlist fault
$(BUILDS:%=netlist-bench-%): netlist-bench-%: $(NETLIST_SIM_DIR)/%/memory.hex sources-%
	@mkdir -p $(NETLIST_SIM_DIR)/$*/rtl
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O1 -j 2 \
	  -I$(COMMON) -I$(RTL) -F $(call filelist,$*) $(SYN)/netlist_tb.sv --top-module uv_netlist_tb \
	  +define+UV_TB_BUILD=$(BUILD_ENUM_$*) --Mdir $(NETLIST_SIM_DIR)/$*/rtl -o Vuv_netlist_tb \
	  > $(NETLIST_SIM_DIR)/$*/rtl/build.log 2>&1 \
	  || { tail -n 30 $(NETLIST_SIM_DIR)/$*/rtl/build.log; exit 1; }
	@timeout $(TEST_TIMEOUT) $(NETLIST_SIM_DIR)/$*/rtl/Vuv_netlist_tb \
	  +memory=$(NETLIST_SIM_DIR)/$*/memory.hex +expected=$(NETLIST_SIM_DIR)/$*/expected.hex \
	  > $(NETLIST_SIM_DIR)/$*/rtl.log 2>&1 || true
	@grep '^netlist_tb' $(NETLIST_SIM_DIR)/$*/rtl.log | sed 's/^/netlist-bench $*: /'
	@grep -q '^netlist_tb: PASS' $(NETLIST_SIM_DIR)/$*/rtl.log \
	  && ! grep -q -E '^(%Error|netlist_tb: error)' $(NETLIST_SIM_DIR)/$*/rtl.log \
	  || { echo "netlist-bench $*: FAIL, log $(NETLIST_SIM_DIR)/$*/rtl.log"; exit 1; }

# The netlist with the platform's cell models and the macro models, from X
$(BUILDS:%=netlist-sim-%): netlist-sim-%: $(NETLIST_SIM_DIR)/%/memory.hex $(NETLIST_SHELLS)
	@test -f $(call netlist_sim_netlist,$*) \
	  || { echo "netlist-sim $*: no netlist $(call netlist_sim_netlist,$*), run make synth-$*"; exit 1; }
	@ls $(NETLIST_CELLS)/*RVT*.v $(NETLIST_CELLS)/empty.v > /dev/null
	@echo "netlist-sim $*: $(call netlist_sim_netlist,$*)"
	$(IVERILOG) -g2012 -I$(COMMON) -o $(NETLIST_SIM_DIR)/$*/netlist.vvp -s uv_netlist_tb \
	  $(SYN)/netlist_tb.sv $(NETLIST_MODELS) $(NETLIST_SHELLS) $(call netlist_sim_netlist,$*) \
	  $(NETLIST_CELLS)/*RVT*.v $(NETLIST_CELLS)/empty.v \
	  > $(NETLIST_SIM_DIR)/$*/compile.log 2>&1 \
	  || { tail -n 30 $(NETLIST_SIM_DIR)/$*/compile.log; exit 1; }
	@/usr/bin/time -v -o $(NETLIST_SIM_DIR)/$*/time.txt timeout $(NETLIST_SIM_TIMEOUT) \
	  $(VVP) -n $(NETLIST_SIM_DIR)/$*/netlist.vvp \
	  +memory=$(NETLIST_SIM_DIR)/$*/memory.hex +expected=$(NETLIST_SIM_DIR)/$*/expected.hex \
	  > $(NETLIST_SIM_DIR)/$*/netlist.log 2>&1 || true
	@awk '/^netlist_tb/ && bench++ < 30 { print "netlist-sim $*: " $$0 } \
	  /^ERROR/ && model++ < 10 { print "netlist-sim $*: " $$0 } \
	  END { if (model) print "netlist-sim $*: " model " macro model check failures" }' \
	  $(NETLIST_SIM_DIR)/$*/netlist.log
	@grep -E 'Elapsed|Maximum resident' $(NETLIST_SIM_DIR)/$*/time.txt | sed 's/^\s*/netlist-sim $*: /'
	@grep -q '^netlist_tb: PASS' $(NETLIST_SIM_DIR)/$*/netlist.log \
	  && ! grep -q -E '^(ERROR|netlist_tb: error)' $(NETLIST_SIM_DIR)/$*/netlist.log \
	  || { echo "netlist-sim $*: FAIL, log $(NETLIST_SIM_DIR)/$*/netlist.log"; exit 1; }
