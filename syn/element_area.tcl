# Cell area of one alignment array element and one traceback element on ASAP7 RVT, slow corner
yosys -import

set build    $::env(ELEMENT_BUILD)
set rtl      $::env(ELEMENT_RTL)
source [file join [file dirname [info script]] cell_mapping.tcl]

# Read one top with the cells and map it
proc map_top {top parameters} {
  global rtl
  read_cells
  set sources [list $rtl/uv_pkg.sv]
  foreach name {clock_gate full_adder half_adder majority ripple_compare ripple_subtract} {
    lappend sources $rtl/common/uv_$name.sv
  }
  lappend sources $rtl/common/uv_fifo.sv $rtl/uv_array_pe.sv $rtl/uv_array_tap.sv $rtl/uv_array.sv
  lappend sources $rtl/uv_tb_pe.sv $rtl/uv_traceback_array.sv
  read_slang -D SYNTHESIS {*}$::env(ELEMENT_DEFINES) -I $rtl/common {*}$sources \
    --top $top {*}$parameters
  hierarchy -check -top $top
  map_cells $top 1
}

set name [string tolower [string map {BUILD_ ""} $build]]

# Alignment array element
map_top uv_array_pe [list -G Build=$build]
lassign [report_cells $out_dir/[string tolower $build].stat] area flops
write_verilog -noattr -noexpr $out_dir/${name}_element.v
puts [format "element_area %s: %.2f um^2 per element" $name $area]

# A chain of four elements for the slow-corner timing step, so that the paths
# from one element into the next are timed as well
design -reset
map_top uv_array [list -G Build=$build -G Pes=4]
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
write_verilog -noattr -noexpr $out_dir/${name}_chain.v

# Traceback element and its chain of four
design -reset
map_top uv_tb_pe [list -G Build=$build]
lassign [report_cells $out_dir/[string tolower $build]_traceback.stat] area flops
write_verilog -noattr -noexpr $out_dir/${name}_traceback_element.v
puts [format "element_area traceback %s: %.2f um^2 per element, %d flops" $name $area $flops]

design -reset
map_top uv_traceback_array [list -G Build=$build -G Pes=4]
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
write_verilog -noattr -noexpr $out_dir/${name}_traceback_chain.v
