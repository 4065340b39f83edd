# Cell area of one alignment array element and one traceback element on ASAP7 RVT, slow corner
yosys -import

set build    $::env(ELEMENT_BUILD)
set rtl      $::env(ELEMENT_RTL)
set platform $::env(ELEMENT_PLATFORM)
set scripts  $::env(ELEMENT_SCRIPTS)
set out_dir  $::env(ELEMENT_OUT)
set libs     [lsort [glob $out_dir/lib/*.lib]]

# The steps and settings below follow the flow's own synthesis script with the
# project's configuration (defines, dont-use list, adder map, ABC script, clock
# period), so the figure tracks what the full synthesis builds. The settings
# come in from the make fragment, which takes them from the flow configuration.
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

# ABC's mapper crashed on this element when the inverter library came first,
# so the libraries are always read in sorted order, AO first.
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

# ABC constraints as the platform sets them
set constr_file $out_dir/abc.constr
set constr [open $constr_file w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr

# Read and map one top, its clock gates and adder cells mapped to the platform cells
proc map_top {top parameters} {
  global platform rtl libs operation_args adder_map seq_lib logic_liberty dont_use abc_script \
    constr_file
  foreach lib $libs {
    read_liberty -lib $lib
  }
  read_verilog -D OPENROAD_CLKGATE $platform/yoSys/cells_clkgate_R.v
  set sources [list $rtl/uv_pkg.sv]
  foreach name {clock_gate full_adder half_adder majority ripple_compare ripple_subtract} {
    lappend sources $rtl/common/uv_$name.sv
  }
  lappend sources $rtl/uv_array_pe.sv $rtl/uv_array.sv $rtl/uv_tb_pe.sv $rtl/uv_traceback_array.sv
  read_slang -D SYNTHESIS {*}$::env(ELEMENT_DEFINES) -I $rtl/common {*}$sources \
    --top $top {*}$parameters
  hierarchy -check -top $top

  synth -flatten -run :fine {*}$operation_args
  synth -top $top -run fine: -noabc {*}$operation_args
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

# Cell area and flop count of the top mapped last
proc report_top {report} {
  global liberty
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
    } elseif {[regexp {^\s+(DFF|DHL|DLL|SDF|ASYNC_DFF)\S*_ASAP7\S*\s+([0-9]+)} $line -> type count]} {
      incr flops $count
    }
  }
  close $stat_file
  if {$area eq ""} {
    error "no chip area in $report"
  }
  if {$flops == 0} {
    error "no flops in $report"
  }
  return [list $area $flops]
}

set name [string tolower [string map {BUILD_ ""} $build]]

# Alignment array element
map_top uv_array_pe [list -G Build=$build]
lassign [report_top $out_dir/[string tolower $build].stat] area flops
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
lassign [report_top $out_dir/[string tolower $build]_traceback.stat] area flops
write_verilog -noattr -noexpr $out_dir/${name}_traceback_element.v
puts [format "element_area traceback %s: %.2f um^2 per element, %d flops" $name $area $flops]

design -reset
map_top uv_traceback_array [list -G Build=$build -G Pes=4]
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
write_verilog -noattr -noexpr $out_dir/${name}_traceback_chain.v
