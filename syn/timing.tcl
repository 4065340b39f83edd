# Slow-corner timing of a synthesized netlist, before placement
set paths   $::env(TIMING_PATHS)

source [file join [file dirname [info script]] timing_load.tcl]

# Ideal clocks, no wire load
puts "timing: netlist $netlist"
puts "timing: clock [get_full_name [lindex [all_clocks] 0]] period [get_property [lindex [all_clocks] 0] period] ps"

puts "\n== Setup summary"
set wns [sta::worst_slack -max]
set tns [sta::total_negative_slack -max]
puts [format "worst setup slack %.1f ps" $wns]
puts [format "total negative slack %.1f ps" $tns]
puts "failing endpoints [sta::endpoint_violation_count max]"

puts "\n== Unconstrained endpoints"
check_setup -verbose -unconstrained_endpoints

puts "\n== Worst endpoints"
report_checks -path_delay max -group_path_count $paths -endpoint_path_count 1 \
  -format summary -digits 1

# Endpoints are charged to the unit whose hierarchy holds them
puts "\n== Worst setup slack per unit"
foreach pin [all_registers -data_pins] {
  set unit [lindex [split [get_full_name $pin] /] 0]
  lappend unit_ends($unit) $pin
}
foreach pin [all_outputs] {
  lappend unit_ends(ports) $pin
}
puts [format "%-18s %9s %10s  %s" unit endpoints "slack ps" startpoint]
foreach unit [lsort [array names unit_ends]] {
  set path [lindex [find_timing_paths -path_delay max -to $unit_ends($unit) \
    -group_path_count 1] 0]
  if {$path eq ""} {
    puts [format "%-18s %9d %10s" $unit [llength $unit_ends($unit)] "no path"]
    continue
  }
  puts [format "%-18s %9d %10.1f  %s" $unit [llength $unit_ends($unit)] \
    [get_property $path slack] [get_full_name [get_property $path startpoint]]]
}

puts "\n== Worst paths"
report_checks -path_delay max -group_path_count 3 -endpoint_path_count 1 \
  -fields {fanout slew cap} -digits 1

puts "\n== Hold summary"
puts [format "worst hold slack %.1f ps" [sta::worst_slack -min]]

puts "\n== End"
