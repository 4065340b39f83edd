# Slow-corner setup slack of a mapped four-element chain
set netlist $::env(ELEMENT_NETLIST)
set period  $::env(ELEMENT_PERIOD)
set name    $::env(ELEMENT_NAME)
set out_dir $::env(ELEMENT_OUT)
set top     $::env(ELEMENT_TOP)

foreach lib [lsort [glob $out_dir/lib/*.lib]] {
  read_liberty $lib
}
read_verilog $netlist
link_design $top

# Ideal clock and the top-level I/O budget. The reset only reaches
# asynchronous pins.
create_clock -name core_clk -period $period [get_ports clk_i]
set io_delay [expr {$period * 0.2}]
set_input_delay $io_delay -clock core_clk [delete_from_list [all_inputs] [get_ports clk_i]]
set_output_delay $io_delay -clock core_clk [all_outputs]

# The traceback chain's slot comes straight from the sweep's chain registers
# (chain_q) with no logic before element 0, so the slot port takes 110 ps in
# place of the 20% budget. That is the latest arrival at a load of those
# registers in the nucleotide engine netlist of make engine_timing before
# placement (105.9 ps, clock to output and fan-out), rounded up. The 20%
# budget put the slot's code about 240 ps later than the engine has it.
set slot_delay 110
if {$top eq "uv_traceback_array"} {
  set_input_delay $slot_delay -clock core_clk [get_ports slot_i*]
}
set_false_path -from [get_ports rst_ni]
sta::set_recovery_removal_checks_enabled 0

# The violation count crashes this OpenSTA build unless a slack query has
# run first, so the worst slack is asked for before it.
set worst [sta::worst_slack -max]
set endpoints [sta::endpoint_violation_count max]
report_checks -path_delay max -group_path_count 1 -digits 1 \
  > $out_dir/${name}_chain.timing
report_checks -path_delay max -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -group_path_count 1 -digits 1 >> $out_dir/${name}_chain.timing

# Register to register only, which leaves out the I/O budget
set reg_paths [find_timing_paths -path_delay max -from [all_registers -clock_pins] \
  -to [all_registers -data_pins] -group_path_count 1]
if {[llength $reg_paths] == 0} {
  puts "element_timing $name: no register to register path found"
  exit 1
}
set reg_worst [get_property [lindex $reg_paths 0] slack]

puts [format "element_timing %s: worst setup slack %.1f ps (register to register %.1f ps), %d failing endpoints, period %s ps" \
  $name $worst $reg_worst $endpoints $period]

