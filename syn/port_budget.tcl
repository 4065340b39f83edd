# Arrival and need at every port bit of the units laid out as partitions,
# from the synthesized netlist before placement. A port between two units of
# the same partition gets rows too, because a bus port that carries it
# between cut units along with other bits stays in the partition. The slow
# corner gives the latest arrival and the setup need, the fast corner
# (BUDGET_CORNER fast) the earliest arrival and the hold need.
set instances $::env(BUDGET_INSTANCES)
set hold [expr {[info exists ::env(BUDGET_CORNER)] && $::env(BUDGET_CORNER) eq "fast"}]

# The traceback engine's netlist times the sweep, and the engine's own ports
# stand for the instance that BUDGET_TOP names in the table. A sweep port bit
# wired straight to one of them takes that bit's figure in the table, because
# nothing of the engine lies between.
set top_instance [expr {[info exists ::env(BUDGET_TOP)] ? $::env(BUDGET_TOP) : ""}]

source [file join [file dirname [info script]] timing_load.tcl]

# Pin properties crash this OpenSTA build unless a slack query has run first
set period [get_property [lindex [all_clocks] 0] period]
if {$hold} {
  puts [format "budget: worst hold slack %.1f ps" [sta::worst_slack -min]]
} else {
  puts [format "budget: worst setup slack %.1f ps" [sta::worst_slack -max]]
}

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
# required time at a receiving load. At the fast corner the arrival is the
# earliest at the driver and the need the latest hold required time at a
# receiving load, which is the hold time of the receiving flop less the
# earliest path to it. Either is empty when no timed path crosses the bit.
# Besides both figures come the top-level port bits on the net, if any.
proc port_timing {instance pin} {
  global period hold
  set inside [expr {[get_property $pin direction] eq "input"}]
  set net [get_nets -of_objects $pin]
  set arrival ""
  set required ""
  set prefix $instance/
  foreach leaf [leaf_pins $net] {
    set direction [get_property $leaf direction]
    set here [expr {[string first $prefix [get_full_name $leaf]] == 0}]
    if {$direction eq "output" && $hold} {
      foreach edge {rise fall} {
        set value [get_property $leaf arrival_min_$edge]
        if {[timed $value] && ($arrival eq "" || $value < $arrival)} {
          set arrival $value
        }
      }
    } elseif {$direction eq "output"} {
      foreach edge {rise fall} {
        set value [get_property $leaf arrival_max_$edge]
        if {[timed $value] && ($arrival eq "" || $value > $arrival)} {
          set arrival $value
        }
      }
    } elseif {$direction eq "input" && $here == $inside && $hold} {
      foreach edge {rise fall} {
        set value [get_property $leaf arrival_min_$edge]
        set slack [get_property $leaf slack_min_$edge]
        if {[timed $value] && [timed $slack] && ($required eq "" || $value - $slack > $required)} {
          set required [expr {$value - $slack}]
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
  if {$hold} {
    set need $required
  } else {
    set need [expr {$required eq "" ? "" : $period - $required}]
  }
  set top_ports [lmap port [get_ports -quiet -of_objects $net] {get_full_name $port}]
  return [list $arrival $need $top_ports]
}

proc later {a b} {
  return [expr {$b ne "" && ($a eq "" || $b > $a) ? $b : $a}]
}

proc earlier {a b} {
  return [expr {$b ne "" && ($a eq "" || $b < $a) ? $b : $a}]
}

proc total {a b} {
  return [expr {$a eq "" && $b eq "" ? "" : ($a eq "" ? 0 : $a) + ($b eq "" ? 0 : $b)}]
}

# Hold margin of a bit, the earliest arrival less the hold need
proc margin {a b} {
  return [expr {$a eq "" || $b eq "" ? "" : $a - $b}]
}

proc show {value} {
  return [expr {$value eq "" ? "untimed" : [format %.1f $value]}]
}

proc figure {value} {
  return [expr {$value eq "" ? "-" : [format %.1f $value]}]
}

# Figures of the table, by instance and port bit. Each row gives the latest
# arrival, the need, the earliest arrival and the hold need, and this corner
# checks two of them.
set fields 6
if {[llength $partition_ports] % $fields != 0} {
  fail "the partition table has [llength $partition_ports] fields, not $fields a row"
}
foreach {instance port table_arrival table_need table_min table_hold} $partition_ports {
  foreach value [list $table_arrival $table_need $table_min $table_hold] {
    if {$value ne "-" && ![string is double -strict $value]} {
      fail "cannot parse the table row $instance $port $table_arrival $table_need $table_min $table_hold"
    }
  }
  if {[catch {partition_bits $port} row_bits]} {
    fail $row_bits
  }
  foreach bit $row_bits {
    if {[info exists rows($instance,$bit)]} {
      fail "table rows $instance [lindex $rows($instance,$bit) 2] and $port overlap"
    }
    if {$hold} {
      set rows($instance,$bit) [list $table_min $table_hold $port]
    } else {
      set rows($instance,$bit) [list $table_arrival $table_need $port]
    }
  }
}

set missing 0
set row_name [expr {$hold ? "budget-hold-row" : "budget-row"}]
set sum_name [expr {$hold ? "hold sum" : "bit sum"}]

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
    lappend lines [string trim "$row_name $instance $bit $bit_direction [figure $bit_arrival]\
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
        set bit_arrival [expr {$hold ? [earlier $bit_arrival $top_arrival] : [later $bit_arrival $top_arrival]}]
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
    set arrival($port) [expr {$hold ? [earlier $arrival($port) $bit_arrival] : [later $arrival($port) $bit_arrival]}]
    set need($port) [later $need($port) $bit_need]
    if {$hold} {
      set sum($port) [earlier $sum($port) [margin $bit_arrival $bit_need]]
    } else {
      set sum($port) [later $sum($port) [total $bit_arrival $bit_need]]
    }
  }
  puts "\n== Ports of $instance"
  puts [format "%-20s %-9s %5s %10s %10s %10s" port direction bits arrival need $sum_name]
  foreach port [lsort [array names bits]] {
    puts [format "%-20s %-9s %5d %10s %10s %10s" $port $direction($port) $bits($port) \
      [show $arrival($port)] [show $need($port)] [show $sum($port)]]
  }
  puts [join $lines "\n"]
}

# Every bit must have a row whose figures cover its own, and every row must
# name a port of the netlist. A bus can be narrower in this build than the
# table's rows, which cover both builds. At the fast corner a row covers a
# bit when its arrival is no later and its need no smaller.
puts "\n== Partition table"
set short $missing
foreach {instance port table_arrival table_need table_min table_hold} $partition_ports {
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
  lassign $measured($key) bit_arrival bit_need
  if {$bit_arrival ne ""} {
    set value [format %.1f $bit_arrival]
    if {$table_arrival eq "-" || ($hold ? $table_arrival > $value : $table_arrival < $value)} {
      puts [format "budget: %s %s %s %s ps is %s the table's %s" $instance $bit \
        [expr {$hold ? "earliest arrival" : "arrival"}] $value [expr {$hold ? "under" : "over"}] $table_arrival]
      incr short
    }
  }
  if {$bit_need ne "" && ($table_need eq "-" || $table_need < [format %.1f $bit_need])} {
    puts [format "budget: %s %s %s %.1f ps is over the table's %s" $instance $bit \
      [expr {$hold ? "hold need" : "need"}] $bit_need $table_need]
    incr short
  }
}
puts "budget: $short figures not covered by the table"

# Hold across the boundary of every bit, from the measured figures, with no
# wire between the partitions
set negative 0
if {$hold} {
  puts "\n== Hold sums"
  set worst ""
  foreach key [lsort [array names measured]] {
    lassign [split $key ,] instance bit
    set value [margin {*}$measured($key)]
    if {$value eq ""} {
      continue
    }
    if {$worst eq "" || $value < [lindex $worst 0]} {
      set worst [list $value $instance $bit]
    }
    if {$value < 0} {
      puts [format "budget: %s %s hold sum %.1f ps is negative" $instance $bit $value]
      incr negative
    }
  }
  if {$worst eq ""} {
    fail "no port bit has both an earliest arrival and a hold need"
  }
  puts [format "budget: worst hold sum %.1f ps at %s %s" {*}$worst]
  puts "budget: $negative port bits with a negative hold sum"
}

puts "\n== End"
if {$short > 0 || $negative > 0} {
  exit 1
}
