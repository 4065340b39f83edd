# Arrival and need at every port of the units laid out as partitions, from
# the synthesized netlist before placement
set instances $::env(BUDGET_INSTANCES)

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
# crosses the port.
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
  return [list $arrival $need]
}

proc show {value} {
  return [expr {$value eq "" ? "untimed" : [format %.1f $value]}]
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
  foreach pin [get_pins $instance/*] {
    set port [regsub {\[[0-9]+\]$} [get_property $pin lib_pin_name] ""]
    lassign [port_timing $instance $pin] pin_arrival pin_need
    if {![info exists bits($port)]} {
      set bits($port) 0
      set arrival($port) ""
      set need($port) ""
      set direction($port) [get_property $pin direction]
    }
    incr bits($port)
    if {$pin_arrival ne "" && ($arrival($port) eq "" || $pin_arrival > $arrival($port))} {
      set arrival($port) $pin_arrival
    }
    if {$pin_need ne "" && ($need($port) eq "" || $pin_need > $need($port))} {
      set need($port) $pin_need
    }
  }
  puts "\n== Ports of $instance"
  puts [format "%-20s %-9s %5s %10s %10s" port direction bits "arrival" "need"]
  foreach port [lsort [array names bits]] {
    puts [format "%-20s %-9s %5d %10s %10s" $port $direction($port) $bits($port) \
      [show $arrival($port)] [show $need($port)]]
    set measured($instance,$port) [list $arrival($port) $need($port)]
  }
}

# Every figure of the partition table in the constraints must cover this
# netlist's, and every port but the clock must have a row
puts "\n== Partition table"
set short 0
foreach {instance port table_arrival table_need} $partition_ports {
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
  if {![string match *,clk_i $key]} {
    puts "budget: no table row for [string map {, { }} $key]"
    incr short
  }
}
puts "budget: $short figures not covered by the table"

puts "\n== End"
if {$short > 0} {
  exit 1
}
