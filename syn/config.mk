# OpenROAD flow configuration, one build per flow variant (UV_BUILD)
UV_SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
UV_RTL_DIR := $(abspath $(UV_SYN_DIR)/../rtl)
UV_BUILD ?= protein

# The whole design is too large to route here, so it is routed in partitions,
# each its own flow variant. UV_UNIT names the module laid out alone
# (uv_array, uv_traceback or uv_traceback_sweep), or a partition cut from a
# larger module: stream and control are the top with the array, the
# traceback engine and the other group of units cut out, and engine is the
# traceback engine without its sweep. The connections of a cut instance
# become partition ports (UV_CUT). A reduced build sets UV_PES, the element
# count of both kinds.
UV_PES ?=
UV_UNIT ?=
UV_VARIANT = $(UV_BUILD)$(if $(UV_UNIT),_$(UV_UNIT:uv_%=%))$(if $(UV_PES),_pes$(UV_PES))
UV_STREAM_UNITS := u_dma u_boundary u_db_stream
UV_CONTROL_UNITS := u_reset_sync u_regs u_cmd u_profile u_hit_filter u_result_writer
UV_CUT_stream := u_array u_traceback $(UV_CONTROL_UNITS)
UV_CUT_control := u_array u_traceback $(UV_STREAM_UNITS)
UV_CUT_engine := u_sweep
export UV_CUT = $(UV_CUT_$(UV_UNIT))
UV_DESIGN_engine := uv_traceback

UV_BUILD_ENUM_protein := uv_pkg::BUILD_PROTEIN
UV_BUILD_ENUM_nucleotide := uv_pkg::BUILD_NUCLEOTIDE

export PLATFORM = asap7
export DESIGN_NAME = $(or $(UV_DESIGN_$(UV_UNIT)),$(filter uv_%,$(UV_UNIT)),uv_swa_top)
export DESIGN_NICKNAME = uv_swa
export FLOW_VARIANT = $(UV_VARIANT)

# Sources from the build's file list, read by slang with the top parameter
export VERILOG_FILES = $(addprefix $(UV_RTL_DIR)/,$(shell sed -e 's@//.*@@' -e '/^\s*[-+]/d' $(UV_RTL_DIR)/uv_$(UV_BUILD).f))
export VERILOG_INCLUDE_DIRS = $(UV_RTL_DIR)/common
export VERILOG_DEFINES = -D UV_ASAP7_MACROS -D UV_ASAP7_CLKGATE -D OPENROAD_CLKGATE \
  $(if $(UV_PES),-D UV_PES=$(UV_PES))
export VERILOG_TOP_PARAMS = Build $(UV_BUILD_ENUM_$(UV_BUILD)) \
  $(if $(filter uv_array,$(UV_UNIT)),AdvanceCopies $(shell expr $(UV_PES) / 16))
export SYNTH_HDL_FRONTEND = slang

# Units under the top stay separate modules so the area report can charge
# every cell to one of them. Each unit is flattened inside. Hierarchical
# optimization still carries constants and unused outputs across the unit
# ports, which would otherwise keep logic behind tied-off client ports. The
# same hook cuts the units of UV_CUT out of the module laid out.
export SYNTH_CANONICALIZE_TCL = $(UV_SYN_DIR)/keep_units.tcl
export SYNTH_OPT_HIER = 1
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# Area-oriented ABC mapping: least area drives the design and the element's
# slow-corner paths keep several hundred ps of slack with it
export ABC_AREA = 1

export SDC_FILE = $(UV_SYN_DIR)/constraint.sdc

# Both corners, the slow one for sign-off
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros the wrappers may pick
UV_MACROS := fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 \
  fakeram7_128x64 fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 \
  fakeram7_2048x39 fakeram_32x46 fakeram_64x20 fakeram_64x22 fakeram_256x64 \
  fakeram_256x128 fakeram_512x8 fakeregfile_32x46 fakeregfile_64x64 \
  fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(UV_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(UV_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# The full builds take a wider macro halo. At 2 um the macro placer left an
# M2 channel under 1 um wide among the RAMs, which the power grid could not
# repair (PDN-0179), in both builds. At 4 um both grids are built. The
# partitions of units hold the same RAMs and take the same halo.
UV_MACRO_HALO_protein := 4 4
UV_MACRO_HALO_nucleotide := 4 4
UV_MACRO_HALO_protein_stream := 4 4
UV_MACRO_HALO_nucleotide_stream := 4 4
UV_MACRO_HALO_protein_control := 4 4
UV_MACRO_HALO_nucleotide_control := 4 4
export MACRO_PLACE_HALO = $(or $(UV_MACRO_HALO_$(UV_VARIANT)),2 2)

# The platform keeps ICG cells out, but the clock-gate wrapper maps to its
# ICG cell. The platform sets this list later, so the value must override it.
# The platform also keeps out the small xp cells to ease routing, which we
# allow because the array is area-bound and placed at low density. Left
# alone, the flop mapping takes DFFHQx4 and DFFLQx4 (0.36 um^2) for every
# plain flop over DFFHQNx1 (0.29 um^2) and an inverter that logic absorbs.
override export DONT_USE_CELLS = SDF* DFFHQx4_ASAP7_75t_R DFFLQx4_ASAP7_75t_R

# The control partition has more ports than a die at 40% has places for on
# its edges (5,175 pins against 4,756 places in the protein build, which
# needs a perimeter of 497 um against 463 um), so its core is placed at 30%.
UV_CORE_UTILIZATION_protein_control := 30
UV_CORE_UTILIZATION_nucleotide_control := 30
export CORE_UTILIZATION = $(or $(UV_CORE_UTILIZATION_$(UV_VARIANT)),40)

# The full nucleotide build is placed at a lower density. At 0.60 the
# routability mode of global placement measured a routing congestion of 1.21
# against its target of 1.01. Each round of cell inflation took it down by
# only about 1% and went back to the snapshot at overflow 0.6, so the
# overflow cycled between 0.6 and 0.3 for about 100 iterations a round with
# ten or more rounds to go (a run was stopped after 1,360 iterations). At
# 0.50 the first check measured 1.009 and the placement went on. The reduced
# builds keep 0.60, which the 64-element nucleotide array routed at.
UV_PLACE_DENSITY_nucleotide := 0.50
export PLACE_DENSITY = $(or $(UV_PLACE_DENSITY_$(UV_VARIANT)),0.60)

# Hold is repaired to a 10 ps margin. The repair after clock tree synthesis
# and global routing works on estimated wires, and with no margin the routed
# 32-element protein array missed fast-corner hold by 0.12 ps on extracted
# wires (a code register feeding the next element, across two gated trees).
export HOLD_SLACK_MARGIN = 10
