# Cell area of one alignment array element and one traceback element per
# build, from Yosys on ASAP7, and the slow-corner slack of four-element chains
# of each from OpenSTA
ELEMENT_AREA_SYN_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
ELEMENT_AREA_RTL ?= $(if $(RTL),$(RTL),$(ELEMENT_AREA_SYN_DIR)/../rtl)
ELEMENT_AREA_DIR ?= $(BUILD_DIR)/element_area
ELEMENT_AREA_PLATFORM = $(FLOW_HOME)/platforms/asap7
ELEMENT_AREA_NLDM = $(ELEMENT_AREA_PLATFORM)/lib/NLDM
ELEMENT_AREA_LIBS := AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
                     SIMPLE_RVT_SS_nldm_211120
ELEMENT_AREA_SEQ_LIB := SEQ_RVT_SS_nldm_220123
YOSYS ?= yosys
STA ?= sta

# Synthesis settings come from the flow configuration, so the element is
# mapped the way the full synthesis maps it. Unset flow variables take the
# flow's defaults.
ifndef UV_SYN_DIR
include $(ELEMENT_AREA_SYN_DIR)/config.mk
endif
ELEMENT_AREA_PERIOD := $(shell sed -n 's/^set clk_period *\([0-9.]*\).*/\1/p' $(SDC_FILE))
ELEMENT_AREA_ENV = ELEMENT_RTL=$(ELEMENT_AREA_RTL) ELEMENT_PLATFORM=$(ELEMENT_AREA_PLATFORM) \
  ELEMENT_FLOW=$(FLOW_HOME) ELEMENT_SCRIPTS=$(FLOW_HOME)/scripts ELEMENT_OUT=$(ELEMENT_AREA_DIR) \
  ELEMENT_DONT_USE="$(DONT_USE_CELLS)" ELEMENT_ADDER_MAP="$(ADDER_MAP_FILE)" \
  ELEMENT_OPERATION_ARGS="$(SYNTH_OPERATIONS_ARGS)" ELEMENT_ABC_AREA=$(if $(ABC_AREA),$(ABC_AREA),0) \
  ELEMENT_PERIOD=$(ELEMENT_AREA_PERIOD) ELEMENT_DEFINES="$(VERILOG_DEFINES)"

# The Liberty files are unpacked into the given folder, which cell_mapping.tcl
# reads, and ABC gets a private temporary folder for its merged library cache.
define element_area_unpack
@mkdir -p $(1)/lib $(1)/tmp
@for lib in $(ELEMENT_AREA_LIBS); do \
  gzip -dc $(ELEMENT_AREA_NLDM)/asap7sc7p5t_$$lib.lib.gz > $(1)/lib/$$lib.lib || exit 1; \
done
@cp $(ELEMENT_AREA_NLDM)/asap7sc7p5t_$(ELEMENT_AREA_SEQ_LIB).lib $(1)/lib/
endef

.PHONY: element_area

element_area:
	@test -n "$(FLOW_HOME)" || { echo "element_area: FLOW_HOME is not set"; exit 1; }
	@test -n "$(ELEMENT_AREA_PERIOD)" || { echo "element_area: no clock period in $(SDC_FILE)"; exit 1; }
	$(call element_area_unpack,$(ELEMENT_AREA_DIR))
	@for build in BUILD_PROTEIN BUILD_NUCLEOTIDE; do \
	  rm -rf $(ELEMENT_AREA_DIR)/tmp/*; \
	  ELEMENT_BUILD=$$build $(ELEMENT_AREA_ENV) TMPDIR=$(abspath $(ELEMENT_AREA_DIR))/tmp \
	  $(YOSYS) -q -l $(ELEMENT_AREA_DIR)/$$build.log -c $(ELEMENT_AREA_SYN_DIR)/element_area.tcl \
	    > $(ELEMENT_AREA_DIR)/$$build.out 2>&1 \
	    || { cat $(ELEMENT_AREA_DIR)/$$build.out; echo "element_area: Yosys failed for $$build"; exit 1; }; \
	  grep "^element_area " $(ELEMENT_AREA_DIR)/$$build.out || exit 1; \
	done
	@for chain in protein:uv_array nucleotide:uv_array protein_traceback:uv_traceback_array \
	  nucleotide_traceback:uv_traceback_array; do \
	  name=$${chain%%:*}; \
	  ELEMENT_NETLIST=$(ELEMENT_AREA_DIR)/$${name}_chain.v ELEMENT_NAME=$$name ELEMENT_TOP=$${chain#*:} \
	  ELEMENT_OUT=$(ELEMENT_AREA_DIR) ELEMENT_PERIOD=$(ELEMENT_AREA_PERIOD) \
	  $(STA) -no_init -no_splash -exit $(ELEMENT_AREA_SYN_DIR)/element_timing.tcl \
	    > $(ELEMENT_AREA_DIR)/$${name}_timing.out 2>&1 \
	    || { cat $(ELEMENT_AREA_DIR)/$${name}_timing.out; echo "element_area: timing failed for $$name"; exit 1; }; \
	  grep "^element_timing " $(ELEMENT_AREA_DIR)/$${name}_timing.out || exit 1; \
	done
