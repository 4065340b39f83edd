# Slow-corner setup slack of the traceback engine mapped on its own
set netlist $::env(ENGINE_NETLIST)
set name    $::env(ENGINE_NAME)
set out_dir $::env(ENGINE_OUT)

foreach lib [concat [lsort [glob $out_dir/lib/*.lib]] $::env(ENGINE_MACRO_LIBS)] {
  read_liberty $lib
}
read_verilog $netlist
link_design uv_traceback

# Port budgets from the partition table, as in the engine's partition run
read_sdc $::env(ENGINE_SDC)
set_false_path -from [get_ports rst_ni]
sta::set_recovery_removal_checks_enabled 0

# Path objects are freed by the next search, so each slack is read at once.
# The violation count crashes this OpenSTA build unless a slack query has
# run first.
proc worst {args} {
  set paths [find_timing_paths -path_delay max {*}$args -group_path_count 1]
  if {[llength $paths] == 0} {
    puts "engine_timing: no path for $args"
    exit 1
  }
  return [get_property [lindex $paths 0] slack]
}
set worst_all [sta::worst_slack -max]
set endpoints [sta::endpoint_violation_count max]
set reg [worst -from [all_registers -clock_pins] -to [all_registers -data_pins]]
set inputs [worst -from [all_inputs -no_clocks]]
set outputs [worst -to [all_outputs]]

set report $out_dir/uv_traceback.timing
report_checks -path_delay max -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -group_path_count 20 -endpoint_path_count 1 -digits 1 -format end > $report
report_checks -path_delay max -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -group_path_count 1 -digits 1 >> $report
report_checks -path_delay max -from [all_inputs -no_clocks] -group_path_count 1 -digits 1 >> $report
report_checks -path_delay max -to [all_outputs] -group_path_count 1 -digits 1 >> $report

puts [format "engine_timing %s: worst setup slack %.1f ps, register to register %.1f ps, from inputs %.1f ps, to outputs %.1f ps, %d failing endpoints" \
  $name $worst_all $reg $inputs $outputs $endpoints]
