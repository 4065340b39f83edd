# Area per unit and per array element, slack per corner, clock gates and routing
source $::env(SCRIPTS_DIR)/load.tcl

set stage $::env(UV_STAGE)
# UV_ARRAY names the array instance. A design that is the array itself has
# none (empty), and every cell is charged to the array. A partition without
# the array has UV_ARRAY set to -.
set array_instance [expr {[info exists ::env(UV_ARRAY)] ? $::env(UV_ARRAY) : ""}]
set has_array [expr {$array_instance ne "-"}]
set array [expr {$array_instance eq "" ? $::env(DESIGN_NAME) : ($has_array ? $array_instance : "")}]
set report_path $::env(REPORTS_DIR)/${stage}_units.rpt

set sdc [expr {[info exists ::env(UV_SDC)] ? $::env(UV_SDC) : $stage}]

load_design $stage.odb $sdc.sdc

# Parasitics as the flow takes them at this stage
if {$stage eq "6_final"} {
  set_propagated_clock [all_clocks]
  if {[file exists $::env(RESULTS_DIR)/6_final.spef]} {
    read_spef $::env(RESULTS_DIR)/6_final.spef
  } else {
    estimate_parasitics -placement
  }
} else {
  estimate_parasitics -placement
}

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set glue "(top level)"

proc cell_kind {master} {
  if {[$master isBlock]} {
    return macro
  }
  if {[$master getType] in {CORE_WELLTAP CORE_SPACER CORE_TIEHIGH_PHYSICAL ENDCAP ENDCAP_PRE ENDCAP_POST}} {
    return physical
  }
  return std
}

proc output_nets {inst} {
  set nets {}
  foreach iterm [$inst getITerms] {
    if {[$iterm isOutputSignal]} {
      set net [$iterm getNet]
      if {$net ne "NULL"} {
        lappend nets $net
      }
    }
  }
  return $nets
}

proc input_nets {inst} {
  set nets {}
  foreach iterm [$inst getITerms] {
    if {[$iterm isInputSignal]} {
      set net [$iterm getNet]
      if {$net ne "NULL"} {
        lappend nets $net
      }
    }
  }
  return $nets
}

proc net_driver {net} {
  foreach iterm [$net getITerms] {
    if {[$iterm isOutputSignal]} {
      return [$iterm getInst]
    }
  }
  return NULL
}

proc net_load {net} {
  if {$net eq ""} {
    return NULL
  }
  foreach iterm [$net getITerms] {
    if {[$iterm isInputSignal]} {
      return [$iterm getInst]
    }
  }
  return NULL
}

# Unit of every cell. A cell that the flow added (buffers, tie and clock
# cells) carries no hierarchy in its name, so it joins the unit of the cell
# that drives its input, followed back through other added cells. A tie cell
# joins the unit of its load.
proc name_unit {name} {
  global array array_instance
  if {$array_instance eq ""} {
    return $array
  }
  set slash [string first / $name]
  if {$slash < 0} {
    return ""
  }
  return [string range $name 0 [expr {$slash - 1}]]
}

proc cell_unit {inst} {
  global unit_of glue
  set id [$inst getId]
  if {[info exists unit_of($id)]} {
    return $unit_of($id)
  }
  set unit [name_unit [$inst getName]]
  if {$unit eq ""} {
    set unit $glue
    set unit_of($id) $glue
    set nets [input_nets $inst]
    if {[llength $nets] == 1} {
      set driver [net_driver [lindex $nets 0]]
      if {$driver ne "NULL"} {
        set unit [cell_unit $driver]
      }
    } elseif {[llength $nets] == 0} {
      set load [net_load [lindex [output_nets $inst] 0]]
      if {$load ne "NULL"} {
        set unit [cell_unit $load]
      }
    }
  }
  set unit_of($id) $unit
  return $unit
}

# Element of an array cell. Flops, clock gates and instantiated cells carry
# their element in the name. Mapped logic and added cells belong to the one
# element that all their fanout reaches, or to the array's shared logic.
proc name_element {name} {
  if {[regexp {(^|/)g_pe\\?\[([0-9]+)\\?\]\.u_pe} $name -> start index]} {
    return $index
  }
  return ""
}

proc cell_element {inst} {
  global element_of array
  set id [$inst getId]
  if {[info exists element_of($id)]} {
    return $element_of($id)
  }
  set named [name_element [$inst getName]]
  if {$named ne ""} {
    set element_of($id) $named
    return $named
  }
  if {[cell_unit $inst] ne $array || [$inst isBlock]} {
    set element_of($id) shared
    return shared
  }
  set element_of($id) shared
  set element ""
  foreach net [output_nets $inst] {
    if {[llength [$net getBTerms]] > 0} {
      set element shared
    }
    foreach iterm [$net getITerms] {
      if {![$iterm isInputSignal] && ![$iterm isClocked]} {
        continue
      }
      set sink [cell_element [$iterm getInst]]
      if {$element eq ""} {
        set element $sink
      } elseif {$element ne $sink} {
        set element shared
      }
      if {$element eq "shared"} {
        break
      }
    }
    if {$element eq "shared"} {
      break
    }
  }
  if {$element eq ""} {
    set element shared
  }
  set element_of($id) $element
  return $element
}

interp recursionlimit {} 100000

# Area sums
set std_total 0.0
set macro_total 0.0
set physical_total 0.0
set cell_total 0
set elements {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  set kind [cell_kind $master]
  if {$kind eq "physical"} {
    set physical_total [expr {$physical_total + $area}]
    continue
  }
  set unit [cell_unit $inst]
  if {![info exists std($unit)]} {
    set std($unit) 0.0
    set macro($unit) 0.0
    set count($unit) 0
  }
  incr count($unit)
  incr cell_total
  if {$kind eq "macro"} {
    set macro($unit) [expr {$macro($unit) + $area}]
    set macro_total [expr {$macro_total + $area}]
    continue
  }
  set std($unit) [expr {$std($unit) + $area}]
  set std_total [expr {$std_total + $area}]
  if {$unit eq $array} {
    set element [cell_element $inst]
    if {![info exists element_area($element)]} {
      set element_area($element) 0.0
      set element_count($element) 0
    }
    set element_area($element) [expr {$element_area($element) + $area}]
    incr element_count($element)
  }
}
if {$std_total <= 0.0 || ($has_array && ![info exists std($array)])} {
  puts "unit_report: error: no standard cells in [expr {$has_array ? $array : $::env(DESIGN_NAME)}]"
  exit 1
}

set report [open $report_path w]
puts $report "design $::env(DESIGN_NAME) stage $stage"

puts $report "\n== Unit area"
puts $report [format "%-20s %9s %12s %12s %8s" unit cells "std um^2" "macro um^2" "std %"]
foreach unit [lsort -command {apply {{a b} {
  upvar #0 std std
  expr {$std($a) < $std($b) ? 1 : ($std($a) > $std($b) ? -1 : 0)}
}}} [array names std]] {
  puts $report [format "%-20s %9d %12.1f %12.1f %8.1f" $unit $count($unit) $std($unit) \
    $macro($unit) [expr {100.0 * $std($unit) / $std_total}]]
}
puts $report [format "%-20s %9d %12.1f %12.1f %8.1f" total $cell_total $std_total $macro_total 100.0]
puts $report [format "physical cells %.1f um^2 (tap and filler cells, not counted above)" $physical_total]

if {$has_array} {
  # Elements
  set indices [lsort -integer [lsearch -all -inline -not [array names element_area] shared]]
  set pes [llength $indices]
  if {$pes == 0 || [lindex $indices end] != $pes - 1} {
    puts "unit_report: error: array elements in $array are not numbered 0 to [expr {$pes - 1}]"
    exit 1
  }
  set own 0.0
  set smallest ""
  set largest ""
  foreach index $indices {
    set area $element_area($index)
    set own [expr {$own + $area}]
    if {$smallest eq "" || $area < $smallest} {
      set smallest $area
    }
    if {$largest eq "" || $area > $largest} {
      set largest $area
    }
  }
  set shared [expr {[info exists element_area(shared)] ? $element_area(shared) : 0.0}]
  puts $report "\n== Array elements"
  puts $report "elements $pes"
  puts $report [format "element area %.2f um^2 average, %.2f smallest, %.2f largest" \
    [expr {$own / $pes}] $smallest $largest]
  puts $report [format "array shared logic %.1f um^2" $shared]
  puts $report [format "array area per element %.2f um^2" [expr {$std($array) / $pes}]]

  puts $report "\n== Array share"
  puts $report "array unit $array"
  puts $report [format "array share %.2f %%" [expr {100.0 * $std($array) / $std_total}]]
}

# Slack per corner from the violating endpoints, or the worst one when none
# fails, with the unit of each of the worst setup endpoints
proc corner_slack {corner path_delay} {
  set corner_args [expr {$corner eq "default" ? {} : [list -corner $corner]}]
  set paths [find_timing_paths -path_delay $path_delay {*}$corner_args \
    -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0]
  if {[llength $paths] == 0} {
    set paths [find_timing_paths -path_delay $path_delay {*}$corner_args]
  }
  set worst ""
  set total 0.0
  foreach path $paths {
    set slack [get_property $path slack]
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
    }
    if {$slack < 0} {
      set total [expr {$total + $slack}]
    }
  }
  if {$worst eq ""} {
    puts "unit_report: error: no $path_delay paths at corner $corner"
    exit 1
  }
  return [list $worst $total [llength $paths]]
}

puts $report "\n== Slack"
set corners [expr {[info exists ::env(CORNERS)] ? $::env(CORNERS) : [list default]}]
foreach corner $corners {
  foreach {path_delay check} {max setup min hold} {
    lassign [corner_slack $corner $path_delay] worst total
    puts $report [format "corner %s %s worst slack %.1f ps" $corner $check $worst]
    puts $report [format "corner %s %s total negative slack %.1f ps" $corner $check $total]
  }
}

puts $report "\n== Worst setup endpoints"
set corner_args [expr {[lindex $corners 0] eq "default" ? {} : [list -corner [lindex $corners 0]]}]
set endpoints {}
foreach path [find_timing_paths -path_delay max -group_path_count 20 -endpoint_path_count 1 \
    {*}$corner_args] {
  lappend endpoints [list [get_property $path slack] [get_full_name [get_property $path endpoint]]]
}
foreach endpoint [lrange [lsort -real -index 0 $endpoints] 0 19] {
  lassign $endpoint slack pin
  set unit [name_unit $pin]
  puts $report [format "%10.1f %-20s %s" $slack [expr {$unit eq "" ? $glue : $unit}] $pin]
}

# Clock gates and the clock tree below each one, of the array or of the
# whole design
proc clock_gates {unit} {
  global block
  set gates 0
  set gated_sinks 0
  set gated_buffers 0
  set unbuffered 0
  foreach inst [$block getInsts] {
    if {![string match ICG* [[$inst getMaster] getName]] || ($unit ne "" && [cell_unit $inst] ne $unit)} {
      continue
    }
    incr gates
    set pending [output_nets $inst]
    set buffered 0
    while {[llength $pending] > 0} {
      set net [lindex $pending 0]
      set pending [lrange $pending 1 end]
      foreach iterm [$net getITerms] {
        if {[$iterm isClocked]} {
          incr gated_sinks
        } elseif {[$iterm isInputSignal]} {
          set sink [$iterm getInst]
          set outputs [output_nets $sink]
          if {[llength $outputs] > 0} {
            incr gated_buffers
            set buffered 1
            lappend pending {*}$outputs
          }
        }
      }
    }
    if {!$buffered} {
      incr unbuffered
    }
  }
  return [list $gates $gated_sinks $gated_buffers $unbuffered]
}

if {$has_array} {
  lassign [clock_gates $array] gates gated_sinks gated_buffers unbuffered
  puts $report "\n== Array clock gates"
  puts $report "array clock gates $gates"
  puts $report "array gated clock sinks $gated_sinks"
  puts $report "array gated clock tree cells $gated_buffers"
  puts $report "array clock gates driving their sinks directly $unbuffered"
}

lassign [clock_gates ""] gates gated_sinks gated_buffers unbuffered
puts $report "\n== Clock gates"
puts $report "clock gates $gates"
puts $report "gated clock sinks $gated_sinks"
puts $report "gated clock tree cells $gated_buffers"
puts $report "clock gates driving their sinks directly $unbuffered"

# Signal nets with two or more pins, and those without a routed wire
if {$stage eq "6_final"} {
  set signal_nets 0
  set unrouted {}
  foreach net [$block getNets] {
    if {[$net getSigType] in {POWER GROUND}} {
      continue
    }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
      continue
    }
    incr signal_nets
    if {[$net getWire] eq "NULL"} {
      lappend unrouted [$net getName]
    }
  }
  puts $report "\n== Routing"
  puts $report "signal nets $signal_nets"
  puts $report "routed nets [expr {$signal_nets - [llength $unrouted]}]"
  puts $report "unrouted nets [llength $unrouted]"
  foreach name [lrange $unrouted 0 19] {
    puts $report "unrouted $name"
  }
}

puts $report "\n== End"
close $report
puts "unit_report: wrote $report_path"
