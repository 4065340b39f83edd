# 575 MHz core clock
set clk_period 1739

create_clock -name core_clk -period $clk_period [get_ports clk_i]

# Port budgets as fractions of the period. The APB read data and PSLVERR
# are combinational from the APB inputs, so the APB input and output budgets
# together leave 60% of the period for that path. Minimum delays are the
# earliest the bus changes after the edge (inputs) and the hold time the bus
# asks for (outputs).
set apb_max_fraction 0.2
set axi_max_fraction 0.25
set input_min_fraction 0.05
set output_hold 0

# A unit laid out on its own (the array of the routed reduced builds) sees
# registers of its neighbours on every port, and gets a third of the period
# on each side.
set unit_max_fraction 0.33

proc port_delays {inputs outputs max_fraction} {
  global clk_period input_min_fraction output_hold
  if {[llength $inputs] > 0} {
    set_input_delay -max [expr {$clk_period * $max_fraction}] -clock core_clk $inputs
    set_input_delay -min [expr {$clk_period * $input_min_fraction}] -clock core_clk $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -max [expr {$clk_period * $max_fraction}] -clock core_clk $outputs
    set_output_delay -min [expr {-$output_hold}] -clock core_clk $outputs
  }
}

# Ports split by bus, by name
proc ports_matching {ports pattern match} {
  set chosen {}
  foreach port $ports {
    if {[string match $pattern [get_full_name $port]] == $match} {
      lappend chosen $port
    }
  }
  return $chosen
}

if {[llength [get_ports -quiet apb_psel_i]] > 0} {
  set inputs [ports_matching [all_inputs -no_clocks] rst_ni 0]
  set outputs [all_outputs]
  port_delays [ports_matching $inputs apb_* 1] [ports_matching $outputs apb_* 1] $apb_max_fraction
  port_delays [ports_matching $inputs apb_* 0] [ports_matching $outputs apb_* 0] $axi_max_fraction

  # The reset input only reaches the synchronizer's asynchronous pins; its
  # synchronous release inside is timed as usual.
  set_false_path -from [get_ports rst_ni]
} else {
  port_delays [all_inputs -no_clocks] [all_outputs] $unit_max_fraction
}
