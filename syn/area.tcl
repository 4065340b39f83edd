# Cell area of each unit under the top, and the array's share of it
set netlist   $::env(AREA_NETLIST)
set libs      $::env(AREA_LIBS)
set top       $::env(AREA_TOP)
set array     $::env(AREA_ARRAY)
set share_min $::env(AREA_SHARE_MIN)

proc fail {message} {
  puts "area: error: $message"
  exit 1
}

# Inputs
foreach path [concat $libs [list $netlist]] {
  if {![file isfile $path]} {
    fail "missing file $path"
  }
}
foreach lib $libs {
  if {[catch {read_liberty $lib} message]} {
    fail "cannot read $lib: $message"
  }
}
if {[catch {read_verilog $netlist} message]} {
  fail "cannot read $netlist: $message"
}
if {[catch {link_design $top} message]} {
  fail "cannot link $top: $message"
}

# Units are the hierarchical instances under the top. A flat netlist has
# none, and its cells cannot be charged to units.
set units {}
foreach instance [get_cells *] {
  if {[get_property $instance is_hierarchical]} {
    lappend units [get_name $instance]
  }
}
if {[lsearch -exact $units $array] < 0} {
  fail "no hierarchical instance $array in $netlist; synthesize with the units kept"
}
set glue "(top level)"
foreach unit [concat $units [list $glue]] {
  set count($unit) 0
  set std($unit) 0.0
  set macro($unit) 0.0
}

# Sum every leaf cell into its unit
foreach instance [get_cells -hierarchical *] {
  if {[get_property $instance is_hierarchical]} {
    continue
  }
  set cell [get_lib_cells -of_objects $instance]
  if {$cell eq ""} {
    fail "no library cell for [get_full_name $instance]"
  }
  set name [get_full_name $instance]
  set slash [string first / $name]
  set unit [expr {$slash < 0 ? $glue : [string range $name 0 [expr {$slash - 1}]]}]
  incr count($unit)
  if {[get_property $cell is_memory]} {
    set macro($unit) [expr {$macro($unit) + [get_property $cell area]}]
  } else {
    set std($unit) [expr {$std($unit) + [get_property $cell area]}]
  }
}

# Report
set std_total 0.0
set macro_total 0.0
set cell_total 0
foreach unit [array names count] {
  set std_total [expr {$std_total + $std($unit)}]
  set macro_total [expr {$macro_total + $macro($unit)}]
  incr cell_total $count($unit)
}
if {$std_total <= 0.0} {
  fail "no standard cells in $netlist"
}

puts "area: netlist $netlist"
puts "\n== Unit area"
puts [format "%-20s %9s %12s %12s %8s" unit cells "std um^2" "macro um^2" "std %"]
foreach unit [lsort -command {apply {{a b} {
  upvar std std
  expr {$std($a) < $std($b) ? 1 : ($std($a) > $std($b) ? -1 : 0)}
}}} [array names count]] {
  puts [format "%-20s %9d %12.1f %12.1f %8.1f" $unit $count($unit) $std($unit) \
    $macro($unit) [expr {100.0 * $std($unit) / $std_total}]]
}
puts [format "%-20s %9d %12.1f %12.1f %8.1f" total $cell_total $std_total $macro_total 100.0]

set outside [expr {$std_total - $std($array)}]
set share [expr {100.0 * $std($array) / $std_total}]
puts "\n== Array share"
puts [format "array %s %.1f um^2, outside %.1f um^2, total %.1f um^2 (macros excluded)" \
  $array $std($array) $outside $std_total]
puts [format "array share %.1f %% (target at least %s %%)" $share $share_min]
puts [format "outside budget %.1f um^2 at the target share" \
  [expr {$std($array) * (100.0 - $share_min) / $share_min}]]
puts "\n== End"

if {$share < $share_min} {
  fail [format "array share %.1f %% is below the %s %% target" $share $share_min]
}
