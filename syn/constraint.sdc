# 575 MHz core clock
set clk_period 1739

create_clock -name core_clk -period $clk_period [get_ports clk_i]

# Port budgets as fractions of the period. The APB budgets date from when the
# read data and PSLVERR were combinational from the APB inputs and together
# left 60% of the period for that path. Both now come from registers.
# Minimum delays are the earliest the bus changes after the edge (inputs) and
# the hold time the bus asks for (outputs).
set apb_max_fraction 0.2
set axi_max_fraction 0.25
set input_min_fraction 0.05
set output_hold 0

# Another unit timed on its own (the traceback engine of make engine_timing)
# gets a third of the period on each side of every port.
set unit_max_fraction 0.33

# The array laid out on its own (the routed reduced builds) gets the budget
# its ports have in the full design. Each figure below is the latest arrival
# at the array's input, or the time still needed after its output, in the full
# protein and nucleotide netlists before placement, rounded up to 10 ps. For
# example the traceback select is decoded from the sweep's state register and
# drives every select of elements 0 to 31 unbuffered (330 ps), and the
# traceback scores pass one gate into the traceback elements' registers
# (50 ps). The row shift is a decode in the profile loader that only reaches the
# row clock gate. The reset pins are not timed before placement, so the reset
# gets the clock to output of its synchronizer flop.

# The wire between the units adds the same allowance on each side, because
# the netlist before placement has none. It is an estimate, not measured.
set unit_wire_delay 150
set unit_input_delays {
  rst_ni        80
  advance_i     150
  slot_i        150
  row_shift_i   640
  row_i         220
  gap_open_i    130
  gap_ext_i     130
  match_i       130
  mismatch_i    130
  n_score_i     130
  tb_sel_i      330
  tb_sel_code_i 120
}
set unit_output_delays {
  slot_o   90
  tb_sub_o 50
}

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
} elseif {[llength [get_ports -quiet tb_sub_o]] > 0} {
  set budgeted {}
  foreach {name delay} $unit_input_delays {
    set ports [get_ports $name]
    set_input_delay -max [expr {$delay + $unit_wire_delay}] -clock core_clk $ports
    set_input_delay -min [expr {$clk_period * $input_min_fraction}] -clock core_clk $ports
    lappend budgeted {*}$ports
  }
  foreach {name delay} $unit_output_delays {
    set ports [get_ports $name]
    set_output_delay -max [expr {$delay + $unit_wire_delay}] -clock core_clk $ports
    set_output_delay -min [expr {-$output_hold}] -clock core_clk $ports
    lappend budgeted {*}$ports
  }

  # Every port needs a budget
  foreach port [concat [all_inputs -no_clocks] [all_outputs]] {
    if {[lsearch -exact $budgeted $port] < 0} {
      error "constraint.sdc: no port budget for [get_full_name $port]"
    }
  }
} else {
  port_delays [all_inputs -no_clocks] [all_outputs] $unit_max_fraction
}
