# Traceback engine mapped on its own, ASAP7 RVT, slow corner
yosys -import

source [file join [file dirname [info script]] cell_mapping.tcl]

# The RAM wrappers pick their macros, which stay black boxes
read_cells $::env(ENGINE_MACRO_LIBS)
design -save cells

set slang_args [list -D SYNTHESIS {*}$::env(ELEMENT_DEFINES) -I $::env(ENGINE_INCLUDE) \
  {*}$::env(ENGINE_SOURCES) --top uv_traceback -G Build=$::env(ENGINE_BUILD)]
read_slang {*}$slang_args
hierarchy -check -top uv_traceback

map_cells uv_traceback 1
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
write_verilog -noattr -noexpr $out_dir/uv_traceback.v

# Standard cells only, since the macros have no area in the Liberty files read
lassign [report_cells $out_dir/uv_traceback.stat] area flops
puts [format "engine_area %s: %.2f um^2 of standard cells, %d flops" \
  [string tolower [string map {uv_pkg::BUILD_ ""} $::env(ENGINE_BUILD)]] $area $flops]

# Area by submodule. The engine is read again with its hierarchy kept and
# mapped without flattening, so the split differs slightly from the flat
# figure above.
design -load cells
read_slang --keep-hierarchy {*}$slang_args
hierarchy -check -top uv_traceback
map_cells uv_traceback 0
tee -q -o $out_dir/uv_traceback_modules.stat stat {*}$liberty
set stat_file [open $out_dir/uv_traceback_modules.stat r]
set modules {}
foreach line [split [read $stat_file] "\n"] {
  if {[regexp {Chip area for module '\\([^$']+)[^']*': *([0-9.]+)} $line -> module value]} {
    if {![dict exists $modules $module]} {
      dict set modules $module [list 0 0.0]
    }
    lassign [dict get $modules $module] count sum
    dict set modules $module [list [incr count] [expr {$sum + $value}]]
  }
}
close $stat_file
if {[dict size $modules] == 0} {
  error "no module areas in $out_dir/uv_traceback_modules.stat"
}
dict for {module figures} $modules {
  lassign $figures count sum
  puts [format "engine_module %-24s %3d instances %9.2f um^2" $module $count $sum]
}
