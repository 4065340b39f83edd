# Cell area of one alignment array element on ASAP7 RVT, slow corner
yosys -import

set build    $::env(ELEMENT_BUILD)
set rtl      $::env(ELEMENT_RTL)
set platform $::env(ELEMENT_PLATFORM)
set out_dir  $::env(ELEMENT_OUT)
set libs     [lsort [glob $out_dir/lib/*.lib]]

# ABC's mapper crashed on this element when the inverter library came first,
# so the libraries are always read in sorted order, AO first.

# Cells the ASAP7 platform keeps out of synthesis
set dont_use {}
foreach pattern {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use -dont_use $pattern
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

# Left alone, dfflibmap takes the non-inverting DFFHQx4 (0.36 um^2) over
# DFFHQNx1 (0.29 um^2) for every plain flop.
set flop_dont_use {-dont_use DFFHQx4_ASAP7_75t_R -dont_use DFFLQx4_ASAP7_75t_R}

# Read the element, its clock gate mapped to the platform cell
foreach lib $libs {
  read_liberty -lib $lib
}
read_verilog -D OPENROAD_CLKGATE $platform/yoSys/cells_clkgate_R.v
read_slang -D SYNTHESIS -D UV_ASAP7_CLKGATE -I $rtl/common \
  $rtl/uv_pkg.sv $rtl/common/uv_clock_gate.sv $rtl/uv_array_pe.sv \
  --top uv_array_pe -G Build=$build

# Map
synth -top uv_array_pe -flatten
dfflibmap -liberty $seq_lib {*}$dont_use {*}$flop_dont_use
opt
abc -D 1739 {*}$logic_liberty {*}$dont_use
opt_clean -purge

# Report
set report $out_dir/[string tolower $build].stat
tee -q -o $report stat {*}$liberty
set area ""
set stat_file [open $report r]
foreach line [split [read $stat_file] "\n"] {
  if {[regexp {Chip area for (top )?module.*: *([0-9.]+)} $line -> top value]} {
    set area $value
  }
}
close $stat_file
if {$area eq ""} {
  error "no chip area in $report"
}
set name [string tolower [string map {BUILD_ ""} $build]]
puts [format "element_area %s: %.2f um^2 per element" $name $area]
