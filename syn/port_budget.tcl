# Arrival and need at every port of the units laid out as partitions, from
# the synthesized netlist before placement. A port between two units of the
# same partition gets a row too, because a bus port that carries it between
# cut units along with other bits stays in the partition.
set instances $::env(BUDGET_INSTANCES)

# The traceback engine's netlist times the sweep, and the engine's own ports
# stand for the instance that BUDGET_TOP names in the table. A sweep port
# wired straight to one of them takes that row's figure, because nothing of
# the engine lies between.
set top_instance [expr {[info exists ::env(BUDGET_TOP)] ? $::env(BUDGET_TOP) : ""}]

source [file join [file dirname [info script]] timing_load.tcl]

# Pin properties crash this OpenSTA build unless a slack query has run first
set period [get_property [lindex [all_clocks] 0] period]
puts [format "budget: worst setup slack %.1f ps" [sta::worst_slack -max]]

# Leaf pins on a net, down through the hierarchy
proc leaf_pins {net} {
  set pins {}
  foreach pin [get_pins -quiet -of_objects $net] {
    set instance [get_cells -of_objects $pin]
    if {[get_property $instance is_hierarchical]} {
      set inner [get_nets -quiet [get_full_name $instance]/[get_property $pin lib_pin_name]]
      if {[llength $inner] == 1} {
        lappend pins {*}[leaf_pins $inner]
      }
    } else {
      lappend pins $pin
    }
  }
  return $pins
}

proc timed {value} {
  return [expr {[string is double -strict $value] && abs($value) < 1e20}]
}

# The arrival of a port is the latest arrival at its driver. Its need is what
# the receiving side still takes after it, the period less the earliest
# required time at a receiving load. Either is empty when no timed path
# crosses the port. Besides both figures comes the top-level port on the
# net, if any.
proc port_timing {instance pin} {
  global period
  set inside [expr {[get_property $pin direction] eq "input"}]
  set net [get_nets -of_objects $pin]
  set arrival ""
  set required ""
  set prefix $instance/
  foreach leaf [leaf_pins $net] {
    set direction [get_property $leaf direction]
    set here [expr {[string first $prefix [get_full_name $leaf]] == 0}]
    if {$direction eq "output"} {
      foreach edge {rise fall} {
        set value [get_property $leaf arrival_max_$edge]
        if {[timed $value] && ($arrival eq "" || $value > $arrival)} {
          set arrival $value
        }
      }
    } elseif {$direction eq "input" && $here == $inside} {
      foreach edge {rise fall} {
        set value [get_property $leaf arrival_max_$edge]
        set slack [get_property $leaf slack_max_$edge]
        if {[timed $value] && [timed $slack] && ($required eq "" || $value + $slack < $required)} {
          set required [expr {$value + $slack}]
        }
      }
    }
  }
  set need [expr {$required eq "" ? "" : $period - $required}]
  set top_port ""
  foreach port [get_ports -quiet -of_objects $net] {
    set top_port [regsub {\[[0-9]+\]$} [get_full_name $port] ""]
  }
  return [list $arrival $need $top_port]
}

proc later {a b} {
  return [expr {$b ne "" && ($a eq "" || $b > $a) ? $b : $a}]
}

proc show {value} {
  return [expr {$value eq "" ? "untimed" : [format %.1f $value]}]
}

proc figure {value} {
  return [expr {$value eq "" ? "-" : [format %.1f $value]}]
}

set missing 0

# Figures of the table, by instance and port
foreach {instance port table_arrival table_need} $partition_ports {
  set rows($instance,$port) [list $table_arrival $table_need]
}

# Bits of a bus take its worst figure
foreach instance $instances {
  if {[llength [get_cells -quiet $instance]] != 1} {
    fail "no instance $instance"
  }
  array unset arrival
  array unset need
  array unset bits
  array unset direction
  array unset via
  foreach pin [get_pins $instance/*] {
    set port [regsub {\[[0-9]+\]$} [get_property $pin lib_pin_name] ""]
    if {$port eq "clk_i"} {
      continue
    }
    lassign [port_timing $instance $pin] pin_arrival pin_need top_port
    if {![info exists bits($port)]} {
      set bits($port) 0
      set arrival($port) ""
      set need($port) ""
      set via($port) ""
      set direction($port) [get_property $pin direction]
    }
    incr bits($port)
    set arrival($port) [later $arrival($port) $pin_arrival]
    set need($port) [later $need($port) $pin_need]
    if {$top_instance ne "" && $top_port ne ""} {
      if {$top_port ni $via($port)} {
        lappend via($port) $top_port
      }
    }
  }
  puts "\n== Ports of $instance"
  puts [format "%-20s %-9s %5s %10s %10s  %s" port direction bits "arrival" "need" "wired to"]
  foreach port [lsort [array names bits]] {
    set wired [expr {$via($port) eq "" ? "" : "$top_instance [join $via($port) {, }]"}]
    puts [format "%-20s %-9s %5d %10s %10s  %s" $port $direction($port) $bits($port) \
      [show $arrival($port)] [show $need($port)] $wired]
    puts [string trim "budget-row $instance $port $direction($port) [figure $arrival($port)]\
      [figure $need($port)] [join [lmap top_port $via($port) {string cat $top_instance:$top_port}]]"]

    # Straight to a port of the engine, the figure of that port's row counts
    foreach top_port $via($port) {
      if {![info exists rows($top_instance,$top_port)]} {
        puts "budget: no table row for $top_instance $top_port, wired to $instance $port"
        incr missing
        continue
      }
      lassign $rows($top_instance,$top_port) top_arrival top_need
      if {$direction($port) eq "input" && $top_arrival ne "-"} {
        set arrival($port) [later $arrival($port) $top_arrival]
      }
      if {$direction($port) ne "input" && $top_need ne "-"} {
        set need($port) [later $need($port) $top_need]
      }
    }
    set measured($instance,$port) [list $arrival($port) $need($port)]
  }
}

# Every figure of the partition table in the constraints must cover this
# netlist's, and every port but the clock must have a row
puts "\n== Partition table"
set short $missing
foreach {instance port table_arrival table_need} $partition_ports {
  if {$instance ni $instances} {
    continue
  }
  if {![info exists measured($instance,$port)]} {
    puts "budget: table row $instance $port matches no port"
    incr short
    continue
  }
  foreach figure [lindex $measured($instance,$port)] table [list $table_arrival $table_need] \
      kind {arrival need} {
    if {$figure ne "" && ($table eq "-" || $table < [format %.1f $figure])} {
      puts [format "budget: %s %s %s %.1f ps is over the table's %s" $instance $port $kind $figure $table]
      incr short
    }
  }
  unset measured($instance,$port)
}
foreach key [array names measured] {
  puts "budget: no table row for [string map {, { }} $key]"
  incr short
}
puts "budget: $short figures not covered by the table"

puts "\n== End"
if {$short > 0} {
  exit 1
}
