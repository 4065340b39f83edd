# Arrival and need at every port bit of the units laid out as partitions,
# from the synthesized netlist before placement. A port between two units of
# the same partition gets rows too, because a bus port that carries it
# between cut units along with other bits stays in the partition.
set instances $::env(BUDGET_INSTANCES)

# The traceback engine's netlist times the sweep, and the engine's own ports
# stand for the instance that BUDGET_TOP names in the table. A sweep port bit
# wired straight to one of them takes that bit's figure in the table, because
# nothing of the engine lies between.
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

# The arrival of a port bit is the latest arrival at its driver. Its need is
# what the receiving side still takes after it, the period less the earliest
# required time at a receiving load. Either is empty when no timed path
# crosses the bit. Besides both figures come the top-level port bits on the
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
  set top_ports [lmap port [get_ports -quiet -of_objects $net] {get_full_name $port}]
  return [list $arrival $need $top_ports]
}

proc later {a b} {
  return [expr {$b ne "" && ($a eq "" || $b > $a) ? $b : $a}]
}

proc total {a b} {
  return [expr {$a eq "" && $b eq "" ? "" : ($a eq "" ? 0 : $a) + ($b eq "" ? 0 : $b)}]
}

proc show {value} {
  return [expr {$value eq "" ? "untimed" : [format %.1f $value]}]
}

proc figure {value} {
  return [expr {$value eq "" ? "-" : [format %.1f $value]}]
}

# Figures of the table, by instance and port bit
if {[llength $partition_ports] % 4 != 0} {
  fail "the partition table has [llength $partition_ports] fields, not four a row"
}
foreach {instance port table_arrival table_need} $partition_ports {
  foreach value [list $table_arrival $table_need] {
    if {$value ne "-" && ![string is double -strict $value]} {
      fail "cannot parse the table row $instance $port $table_arrival $table_need"
    }
  }
  if {[catch {partition_bits $port} row_bits]} {
    fail $row_bits
  }
  foreach bit $row_bits {
    if {[info exists rows($instance,$bit)]} {
      fail "table rows $instance [lindex $rows($instance,$bit) 2] and $port overlap"
    }
    set rows($instance,$bit) [list $table_arrival $table_need $port]
  }
}

set missing 0

# Every bit on its own, with the worst bit of each port for the summary
foreach instance $instances {
  if {[llength [get_cells -quiet $instance]] != 1} {
    fail "no instance $instance"
  }
  array unset bits
  array unset direction
  array unset arrival
  array unset need
  array unset sum
  set lines {}
  foreach pin [get_pins $instance/*] {
    set bit [get_property $pin lib_pin_name]
    set port [regsub {\[[0-9]+\]$} $bit ""]
    if {$port eq "clk_i"} {
      continue
    }
    lassign [port_timing $instance $pin] bit_arrival bit_need top_ports
    set bit_direction [get_property $pin direction]
    set wired {}
    if {$top_instance ne ""} {
      set wired $top_ports
    }
    lappend lines [string trim "budget-row $instance $bit $bit_direction [figure $bit_arrival]\
      [figure $bit_need] [join [lmap top_port $wired {string cat $top_instance:$top_port}]]"]

    # Straight to a port of the engine, the figure of that bit's row counts
    foreach top_port $wired {
      if {![info exists rows($top_instance,$top_port)]} {
        puts "budget: no table row for $top_instance $top_port, wired to $instance $bit"
        incr missing
        continue
      }
      lassign $rows($top_instance,$top_port) top_arrival top_need
      if {$bit_direction eq "input" && $top_arrival ne "-"} {
        set bit_arrival [later $bit_arrival $top_arrival]
      }
      if {$bit_direction ne "input" && $top_need ne "-"} {
        set bit_need [later $bit_need $top_need]
      }
    }
    set measured($instance,$bit) [list $bit_arrival $bit_need]
    set seen($instance,$port) 1

    if {![info exists bits($port)]} {
      set bits($port) 0
      set direction($port) $bit_direction
      set arrival($port) ""
      set need($port) ""
      set sum($port) ""
    }
    incr bits($port)
    set arrival($port) [later $arrival($port) $bit_arrival]
    set need($port) [later $need($port) $bit_need]
    set sum($port) [later $sum($port) [total $bit_arrival $bit_need]]
  }
  puts "\n== Ports of $instance"
  puts [format "%-20s %-9s %5s %10s %10s %10s" port direction bits arrival need "bit sum"]
  foreach port [lsort [array names bits]] {
    puts [format "%-20s %-9s %5d %10s %10s %10s" $port $direction($port) $bits($port) \
      [show $arrival($port)] [show $need($port)] [show $sum($port)]]
  }
  puts [join $lines "\n"]
}

# Every bit must have a row whose figures cover its own, and every row must
# name a port of the netlist. A bus can be narrower in this build than the
# table's rows, which cover both builds.
puts "\n== Partition table"
set short $missing
foreach {instance port table_arrival table_need} $partition_ports {
  if {$instance in $instances && ![info exists seen($instance,[regsub {\[.*$} $port ""])]} {
    puts "budget: table row $instance $port matches no port"
    incr short
  }
}
foreach key [lsort [array names measured]] {
  lassign [split $key ,] instance bit
  if {![info exists rows($key)]} {
    puts "budget: no table row for $instance $bit"
    incr short
    continue
  }
  lassign $rows($key) table_arrival table_need
  foreach figure $measured($key) table [list $table_arrival $table_need] kind {arrival need} {
    if {$figure ne "" && ($table eq "-" || $table < [format %.1f $figure])} {
      puts [format "budget: %s %s %s %.1f ps is over the table's %s" $instance $bit $kind $figure $table]
      incr short
    }
  }
}
puts "budget: $short figures not covered by the table"

puts "\n== End"
if {$short > 0} {
  exit 1
}
