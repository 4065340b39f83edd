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

# Partitions laid out on their own (see the README, Place and route) take the
# figures of the full netlists (make port-budgets), the latest of both builds
# rounded up to 10 ps. Each row gives a port's arrival (the latest at its
# driver) and need (what its receiving side still takes after it). A
# partition takes the arrival at its inputs and the need at its outputs, each
# with the wire allowance below. A port that no timed path crosses in either
# build (-) gets the wire allowance alone. The reset pins are not timed before
# placement, so the synchronized reset gets the clock to output of its
# synchronizer flop (80 ps). The sweep's ports come from the traceback
# engine's own netlist, because the full netlist flattens the engine, and a
# sweep port wired straight to a port of the engine takes that port's row.
# For example the traceback select is decoded from the sweep's state register
# and drives every select of elements 0 to 31 unbuffered, and the traceback
# scores pass one gate into the traceback elements' registers. The rows come
# from make port-budgets-update, so they are not edited by hand.

# The wire between two partitions adds the same allowance on each side,
# because the netlist before placement has none. It is an estimate, not
# measured.
set unit_wire_delay 150
set partition_ports {
  u_array     advance_i         150  240
  u_array     gap_ext_i         140   60
  u_array     gap_open_i        150  730
  u_array     match_i           120   60
  u_array     mismatch_i        120   60
  u_array     n_score_i         120   60
  u_array     row_i             220   70
  u_array     row_shift_i       300   70
  u_array     rst_ni             80    -
  u_array     slot_i            150 1060
  u_array     slot_o            300   90
  u_array     tb_sel_code_i     120 1080
  u_array     tb_sel_i          360 1150
  u_array     tb_sub_o          820   50
  u_traceback busy_o            310   50
  u_traceback done_o            250  280
  u_traceback err_o             130  490
  u_traceback idle_o            570  320
  u_traceback job_cfg_i         150 1010
  u_traceback job_stop_i        190  320
  u_traceback rd_data_i         570  510
  u_traceback rd_data_ready_o     -    -
  u_traceback rd_data_valid_i   210 1060
  u_traceback rd_req_o          840  100
  u_traceback rd_req_ready_i    130  690
  u_traceback rd_req_valid_o    400   70
  u_traceback rec_count_i       150  170
  u_traceback rec_fill_o        180  740
  u_traceback rec_idle_i        160  440
  u_traceback rec_o             950  500
  u_traceback rec_ready_i       710  430
  u_traceback rec_reserve_o     280  640
  u_traceback rec_valid_o       360  780
  u_traceback rst_ni             80    -
  u_traceback start_i           100  510
  u_traceback tb_row_active_o   580   90
  u_traceback tb_row_code_o     670  300
  u_traceback tb_row_ready_i    120  490
  u_traceback tb_row_shifted_i  310  220
  u_traceback tb_row_valid_o    640  460
  u_traceback tb_sel_code_o     120 1080
  u_traceback tb_sel_o          360 1150
  u_traceback tb_sub_i          820   50
  u_traceback wr_data_o         220  160
  u_traceback wr_data_ready_i   110  840
  u_traceback wr_data_valid_o   450  510
  u_traceback wr_req_o          830   90
  u_traceback wr_req_ready_i    150  570
  u_traceback wr_req_valid_o    290   80
  u_traceback wr_resp_i         290   60
  u_traceback wr_resp_ready_o     -    -
  u_traceback wr_resp_valid_i   270  390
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

# Partition ports are timed against the clock where it reaches a flop of
# the partition that no clock gate drives, not against the clock at the port.
# The budgets come from ideal clocks, so they hold relative to the clock at
# the flops on both sides, which in the chip would share one insertion delay.
# Against the clock at the port every output would lose the partition's own
# insertion delay (about 470 ps in the units partition) and every input gain it.
proc partition_clock_pin {} {
  set pins {}
  foreach pin [all_registers -clock_pins] {
    if {[get_full_name [get_nets -of_objects $pin]] eq "clk_i"} {
      lappend pins [get_full_name $pin]
    }
  }
  if {[llength $pins] == 0} {
    error "constraint.sdc: no flop clocked straight from clk_i"
  }
  return [get_pins [lindex [lsort $pins] 0]]
}

# Budgets of partition ports, given the name a port has in the partition
# for every instance port of the table
proc partition_delays {port_name} {
  global partition_ports unit_wire_delay clk_period input_min_fraction output_hold
  set reference [partition_clock_pin]
  set budgeted {}
  foreach {instance name arrival need} $partition_ports {
    set ports [get_ports -quiet [$port_name $instance $name]]
    if {[llength $ports] == 0} {
      continue
    }
    set inputs {}
    set outputs {}
    foreach port $ports {
      if {[get_property $port direction] eq "input"} {
        lappend inputs $port
      } else {
        lappend outputs $port
      }
    }
    if {[llength $inputs] > 0} {
      set delay [expr {$arrival eq "-" ? 0 : $arrival}]
      set_input_delay -max [expr {$delay + $unit_wire_delay}] -clock core_clk \
        -reference_pin $reference $inputs
      set_input_delay -min [expr {$clk_period * $input_min_fraction}] -clock core_clk \
        -reference_pin $reference $inputs
    }
    if {[llength $outputs] > 0} {
      set delay [expr {$need eq "-" ? 0 : $need}]
      set_output_delay -max [expr {$delay + $unit_wire_delay}] -clock core_clk \
        -reference_pin $reference $outputs
      set_output_delay -min [expr {-$output_hold}] -clock core_clk -reference_pin $reference $outputs
    }
    lappend budgeted {*}$ports
  }
  return $budgeted
}

proc cut_port_name {instance name} {
  return ${instance}__$name
}

proc engine_port_name {instance name} {
  return [expr {$instance eq "u_traceback" ? $name : $instance eq "u_sweep" ? "u_sweep__$name" : ""}]
}

proc sweep_port_name {instance name} {
  return [expr {$instance eq "u_sweep" ? $name : ""}]
}

proc array_port_name {instance name} {
  return [expr {$instance eq "u_array" ? $name : ""}]
}

# Every port needs a budget
proc check_budgeted {budgeted} {
  foreach port [concat [all_inputs -no_clocks] [all_outputs]] {
    if {[lsearch -exact $budgeted $port] < 0} {
      error "constraint.sdc: no port budget for [get_full_name $port]"
    }
  }
}

if {[llength [get_ports -quiet apb_psel_i]] > 0} {
  # Ports to the units cut out of the top
  set cut [get_ports -quiet *__*]
  set inputs {}
  foreach port [ports_matching [all_inputs -no_clocks] rst_ni 0] {
    if {[lsearch -exact $cut $port] < 0} {
      lappend inputs $port
    }
  }
  set outputs {}
  foreach port [all_outputs] {
    if {[lsearch -exact $cut $port] < 0} {
      lappend outputs $port
    }
  }
  port_delays [ports_matching $inputs apb_* 1] [ports_matching $outputs apb_* 1] $apb_max_fraction
  port_delays [ports_matching $inputs apb_* 0] [ports_matching $outputs apb_* 0] $axi_max_fraction

  # The reset input only reaches the synchronizer's asynchronous pins; its
  # synchronous release inside is timed as usual.
  set_false_path -from [get_ports rst_ni]

  if {[llength $cut] > 0} {
    set budgeted [concat $inputs $outputs [get_ports rst_ni] [partition_delays cut_port_name]]
    check_budgeted $budgeted
  }
} elseif {[llength [get_ports -quiet rec_o]] > 0} {
  check_budgeted [partition_delays engine_port_name]
} elseif {[llength [get_ports -quiet ckpt_base_i]] > 0} {
  check_budgeted [partition_delays sweep_port_name]
} elseif {[llength [get_ports -quiet tb_sub_o]] > 0} {
  check_budgeted [partition_delays array_port_name]
} else {
  port_delays [all_inputs -no_clocks] [all_outputs] $unit_max_fraction
}
