# ASAP7 RVT slow-corner mapping shared by element_area.tcl and engine_timing.tcl

set platform $::env(ELEMENT_PLATFORM)
set scripts  $::env(ELEMENT_SCRIPTS)
set out_dir  $::env(ELEMENT_OUT)
set libs     [lsort [glob $out_dir/lib/*.lib]]

# The steps and settings below follow the flow's own synthesis script with the
# project's configuration (defines, dont-use list, adder map, ABC script, clock
# period), so the figures track what the full synthesis builds. The settings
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

# ABC's mapper crashed on an element when the inverter library came first,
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

# Cell libraries as black boxes, then any macro libraries, then the clock gate
proc read_cells {{macro_libs {}}} {
  global libs platform
  foreach lib [concat $libs $macro_libs] {
    read_liberty -lib $lib
  }
  read_verilog -D OPENROAD_CLKGATE $platform/yoSys/cells_clkgate_R.v
}

# Map the elaborated top to cells, with adder cells mapped to the platform cells
proc map_cells {top flatten} {
  global operation_args adder_map seq_lib logic_liberty dont_use abc_script constr_file
  synth {*}[expr {$flatten ? "-flatten" : ""}] -run :fine {*}$operation_args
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

# Standard-cell area and flop count of the design, with the stat report kept
proc report_cells {report} {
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
