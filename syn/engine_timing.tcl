# Traceback engine mapped on its own, ASAP7 RVT, slow corner
yosys -import

set platform $::env(ELEMENT_PLATFORM)
set scripts  $::env(ELEMENT_SCRIPTS)
set out_dir  $::env(ELEMENT_OUT)
set libs     [lsort [glob $out_dir/lib/*.lib]]

# Same steps and settings as element_area.tcl, which follows the flow's own
# synthesis script. The RAM wrappers pick their macros, which stay black boxes.
set dont_use {}
foreach pattern $::env(ELEMENT_DONT_USE) {
  lappend dont_use -dont_use $pattern
}
set adder_map $::env(ELEMENT_ADDER_MAP)
set operation_args $::env(ELEMENT_OPERATION_ARGS)
if {$operation_args eq ""} {
  set operation_args [list -extra-map $::env(ELEMENT_FLOW)/platforms/common/lcu_kogge_stone.v]
}
if {$::env(ELEMENT_ABC_AREA)} {
  set abc_script $scripts/abc_area.script
} else {
  set abc_script $scripts/abc_speed.script
}

set liberty {}
set logic_liberty {}
foreach lib $libs {
  lappend liberty -liberty $lib
  if {[string match *SEQ* $lib]} {
    set seq_lib $lib
  } else {
    lappend logic_liberty -liberty $lib
  }
}

set constr_file $out_dir/abc.constr
set constr [open $constr_file w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr

foreach lib $libs {
  read_liberty -lib $lib
}
foreach lib $::env(ENGINE_MACRO_LIBS) {
  read_liberty -lib $lib
}
read_verilog -D OPENROAD_CLKGATE $platform/yoSys/cells_clkgate_R.v
design -save cells
set slang_args [list -D SYNTHESIS {*}$::env(ELEMENT_DEFINES) -I $::env(ENGINE_INCLUDE) \
  {*}$::env(ENGINE_SOURCES) --top uv_traceback -G Build=$::env(ENGINE_BUILD)]
read_slang {*}$slang_args
hierarchy -check -top uv_traceback

proc map_engine {flatten} {
  upvar operation_args operation_args adder_map adder_map seq_lib seq_lib dont_use dont_use
  upvar abc_script abc_script logic_liberty logic_liberty constr_file constr_file
  synth {*}[expr {$flatten ? "-flatten" : ""}] -run :fine {*}$operation_args
  synth -top uv_traceback -run fine: -noabc {*}$operation_args
  opt -purge
  if {$adder_map ne ""} {
    extract_fa
    techmap -map $adder_map
    techmap
    opt -fast -purge
  }
  dfflibmap -liberty $seq_lib {*}$dont_use
  opt
  setundef -zero
  abc -script $abc_script {*}$logic_liberty {*}$dont_use -constr $constr_file \
    -D $::env(ELEMENT_PERIOD)
  splitnets
  opt_clean -purge
}

map_engine 1
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
write_verilog -noattr -noexpr $out_dir/uv_traceback.v

# Standard cells only, since the macros have no area in the Liberty files read
set report $out_dir/uv_traceback.stat
tee -q -o $report stat {*}$liberty
set area ""
set flops 0
set stat_file [open $report r]
foreach line [split [read $stat_file] "\n"] {
  if {[regexp {Chip area for (top )?module.*: *([0-9.]+)} $line -> top value]} {
    set area $value
  }
  if {[regexp {^\s+([0-9]+)\s+(\S+\s+)?(DFF|DHL|DLL|SDF|ASYNC_DFF)\S*_ASAP7} $line -> count]} {
    incr flops $count
  }
}
close $stat_file
if {$area eq "" || $flops == 0} {
  error "no chip area or no flops in $report"
}
puts [format "engine_area %s: %.2f um^2 of standard cells, %d flops" \
  [string tolower [string map {uv_pkg::BUILD_ ""} $::env(ENGINE_BUILD)]] $area $flops]

# Area by submodule. The engine is read again with its hierarchy kept and
# mapped without flattening, so the split differs slightly from the flat
# figure above.
design -load cells
read_slang --keep-hierarchy {*}$slang_args
hierarchy -check -top uv_traceback
map_engine 0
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
