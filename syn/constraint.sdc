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
# rounded up to 10 ps. Each row gives the arrival (the latest at the driver)
# and need (what the receiving side still takes after it) of a single-bit
# port or of a run of bus bits with the same figures, so every bit is
# budgeted by its own paths and not by the worst bit of its bus. A partition
# takes the arrival at its inputs and the need at its outputs, each with the
# wire allowance below. A bit that no timed path crosses in either build (-)
# gets the wire allowance alone. The reset pins are not timed before
# placement, so the synchronized reset gets the clock to output of its
# synchronizer flop (80 ps). The sweep's ports come from the traceback
# engine's own netlist, because the full netlist flattens the engine, and a
# sweep port bit wired straight to a port of the engine takes that bit's row.
# make port-budgets-update writes the rows from the measurements. A figure
# that no timed path gives in either build keeps the value it has here, which
# is how the reset rows keep their 80 ps.

# The wire between two partitions adds the same allowance on each side,
# because the netlist before placement has none. It is an estimate, not
# measured.
set unit_wire_delay 150
set partition_ports {
  u_array         advance_i            150  990
  u_array         gap_ext_i            140   60
  u_array         gap_open_i           140  730
  u_array         group_cfg_i          110   40
  u_array         match_i              120   60
  u_array         mismatch_i           120   60
  u_array         n_score_i            120   60
  u_array         row_i                220   70
  u_array         row_shift_i          290   70
  u_array         rst_ni                80    -
  u_array         slot_i               150 1040
  u_array         slot_o               240   90
  u_array         tap_o                310  150
  u_array         tap_on_i             330 1230
  u_array         tap_ready_i         1280  280
  u_array         tap_room_o           680  750
  u_array         tap_stream_i         350   70
  u_array         tap_valid_o          650  900
  u_array         tb_sel_code_i        120 1130
  u_array         tb_sel_i             360 1190
  u_array         tb_sub_o             880   50
  u_traceback     busy_o               350   50
  u_traceback     done_o               210  280
  u_traceback     err_o                150  510
  u_traceback     idle_o               680  340
  u_traceback     job_cfg_i            250 1100
  u_traceback     job_stop_i           170  320
  u_traceback     rd_data_i            570  530
  u_traceback     rd_data_ready_o        -    -
  u_traceback     rd_data_valid_i      210 1040
  u_traceback     rd_req_o             830   90
  u_traceback     rd_req_ready_i       140  700
  u_traceback     rd_req_valid_o       400   70
  u_traceback     rec_count_i          160  180
  u_traceback     rec_fill_o           130  830
  u_traceback     rec_idle_i           280  390
  u_traceback     rec_o                980  360
  u_traceback     rec_ready_i          830  480
  u_traceback     rec_reserve_o        290  700
  u_traceback     rec_valid_o          390  910
  u_traceback     rst_ni                80    -
  u_traceback     start_i              100  450
  u_traceback     tb_row_active_o      480   90
  u_traceback     tb_row_code_o        560  300
  u_traceback     tb_row_ready_i       120  630
  u_traceback     tb_row_shifted_i     280  300
  u_traceback     tb_row_valid_o       540  460
  u_traceback     tb_sel_code_o        120 1130
  u_traceback     tb_sel_o             360 1190
  u_traceback     tb_sub_i             880   50
  u_traceback     wr_data_o            220   80
  u_traceback     wr_data_ready_i      110  770
  u_traceback     wr_data_valid_o      440  500
  u_traceback     wr_req_o             870   90
  u_traceback     wr_req_ready_i       150  540
  u_traceback     wr_req_valid_o       310   80
  u_traceback     wr_resp_i            290   60
  u_traceback     wr_resp_ready_o        -    -
  u_traceback     wr_resp_valid_i      320  390
  u_reset_sync    rst_ni                 -    -
  u_reset_sync    rst_no                80    -
  u_dma           axi_araddr_o         120    -
  u_dma           axi_arburst_o          -    -
  u_dma           axi_arcache_o          -    -
  u_dma           axi_arid_o           100    -
  u_dma           axi_arlen_o          100    -
  u_dma           axi_arlock_o           -    -
  u_dma           axi_arprot_o           -    -
  u_dma           axi_arqos_o            -    -
  u_dma           axi_arready_i          -  310
  u_dma           axi_arsize_o           -    -
  u_dma           axi_arvalid_o        110    -
  u_dma           axi_awaddr_o         120    -
  u_dma           axi_awburst_o          -    -
  u_dma           axi_awcache_o          -    -
  u_dma           axi_awid_o           140    -
  u_dma           axi_awlen_o          140    -
  u_dma           axi_awlock_o           -    -
  u_dma           axi_awprot_o           -    -
  u_dma           axi_awqos_o            -    -
  u_dma           axi_awready_i          -  410
  u_dma           axi_awsize_o           -    -
  u_dma           axi_awvalid_o        120    -
  u_dma           axi_bid_i              -   70
  u_dma           axi_bready_o         110  470
  u_dma           axi_bresp_i            -   70
  u_dma           axi_bvalid_i           -  150
  u_dma           axi_rdata_i            -   50
  u_dma           axi_rid_i              -  870
  u_dma           axi_rlast_i            -  490
  u_dma           axi_rready_o           -    -
  u_dma           axi_rresp_i            -   70
  u_dma           axi_rvalid_i           -  830
  u_dma           axi_wdata_o          220    -
  u_dma           axi_wlast_o          100    -
  u_dma           axi_wready_i           -  560
  u_dma           axi_wstrb_o            -    -
  u_dma           axi_wvalid_o         110    -
  u_dma           idle_o               360  340
  u_dma           rd_data_o            570  730
  u_dma           rd_data_ready_i      730  160
  u_dma           rd_data_valid_o      210 1040
  u_dma           rd_req_down_i        550   90
  u_dma           rd_req_i             980  150
  u_dma           rd_req_ready_o       180  700
  u_dma           rd_req_valid_i       430   80
  u_dma           rst_ni                 -    -
  u_dma           wr_data_i           1030   90
  u_dma           wr_data_ready_o      110  790
  u_dma           wr_data_valid_i      860  550
  u_dma           wr_req_i            1010   90
  u_dma           wr_req_ready_o       150  540
  u_dma           wr_req_valid_i       310   80
  u_dma           wr_resp_o            290  220
  u_dma           wr_resp_ready_i        -    -
  u_dma           wr_resp_valid_o      340  390
  u_boundary      advance_o            150  990
  u_boundary      err_o                140  520
  u_boundary      idle_o               480  340
  u_boundary      job_cfg_i            360  980
  u_boundary      job_stop_i           170 1390
  u_boundary      packed_rows_i        130   90
  u_boundary      pass_done_o          100  400
  u_boundary      pass_start_i         140  980
  u_boundary      pass_strip_i         140  570
  u_boundary      perf_advance_o       270   70
  u_boundary      perf_cells_o         310   50
  u_boundary      perf_in_pass_o       140   70
  u_boundary      perf_seq_done_o      100   40
  u_boundary      perf_stall_in_o      100   40
  u_boundary      perf_stall_out_o     100   40
  u_boundary      refill_data_i        180  390
  u_boundary      refill_data_ready_o    -    -
  u_boundary      refill_data_valid_i  150  810
  u_boundary      refill_req_o         980  140
  u_boundary      refill_req_ready_i   130  530
  u_boundary      refill_req_valid_o   110   70
  u_boundary      res_i                620  850
  u_boundary      res_ready_o          960  470
  u_boundary      res_valid_i          200  820
  u_boundary      result_o             220 1010
  u_boundary      result_ready_i       710  620
  u_boundary      result_valid_o       540  780
  u_boundary      rst_ni                 -    -
  u_boundary      seq_i                550  780
  u_boundary      seq_ready_o          960   90
  u_boundary      seq_valid_i          200  910
  u_boundary      slot_i               240   90
  u_boundary      slot_o               150 1040
  u_boundary      spill_data_o         260   90
  u_boundary      spill_data_ready_i   110  790
  u_boundary      spill_data_valid_o   120  550
  u_boundary      spill_req_o         1010   90
  u_boundary      spill_req_ready_i    140  310
  u_boundary      spill_req_valid_o    140   80
  u_boundary      spill_resp_i         290  220
  u_boundary      spill_resp_ready_o     -    -
  u_boundary      spill_resp_valid_i   340  230
  u_boundary      stream_end_i         130  860
  u_boundary      tap_i                310  150
  u_boundary      tap_on_o             330 1230
  u_boundary      tap_ready_o         1280  280
  u_boundary      tap_room_i           680  750
  u_boundary      tap_stream_o         350   70
  u_boundary      tap_valid_i          650  900
  u_db_stream     err_o                120  530
  u_db_stream     hd_data_i            110  580
  u_db_stream     hd_data_ready_o      470  160
  u_db_stream     hd_data_valid_i      160  430
  u_db_stream     hd_req_o              90  140
  u_db_stream     hd_req_ready_i       140  540
  u_db_stream     hd_req_valid_o       110   70
  u_db_stream     idle_o               250  340
  u_db_stream     job_cfg_i            120  560
  u_db_stream     job_stop_i           170  570
  u_db_stream     pass_start_i         140  500
  u_db_stream     res_data_i            90  350
  u_db_stream     res_data_ready_o     240  150
  u_db_stream     res_data_valid_i     160  380
  u_db_stream     res_o                620  850
  u_db_stream     res_ready_i          960  470
  u_db_stream     res_req_down_o       550  150
  u_db_stream     res_req_o            790  150
  u_db_stream     res_req_ready_i      180  530
  u_db_stream     res_req_valid_o      150   70
  u_db_stream     res_valid_o          200  820
  u_db_stream     rst_ni                 -    -
  u_db_stream     seq_o                420  780
  u_db_stream     seq_ready_i          960   90
  u_db_stream     seq_valid_o          200  910
  u_db_stream     stream_end_o         130  860
  u_regs          active_queue_i       240  400
  u_regs          busy_i               340  440
  u_regs          enable_o             110  410
  u_regs          irq_o                 90    -
  u_regs          job_end_i            370  780
  u_regs          job_end_valid_i      210  260
  u_regs          paddr_i                -  760
  u_regs          penable_i              -  440
  u_regs          perf_i               350   70
  u_regs          pprot_i                -    -
  u_regs          prdata_o              90    -
  u_regs          pready_o             100    -
  u_regs          psel_i                 -  440
  u_regs          pslverr_o             90    -
  u_regs          pstrb_i                -  620
  u_regs          pwdata_i               -  580
  u_regs          pwrite_i               -  370
  u_regs          queue_abort_o        100  560
  u_regs          queue_busy_i         430  330
  u_regs          queue_cfg_o          140  670
  u_regs          queue_resume_o       100   70
  u_regs          queue_ring_reset_o   220  440
  u_regs          queue_state_i        130  510
  u_regs          rst_ni                 -    -
  u_regs          scratch_base_o       130   30
  u_regs          scratch_size_o       130   30
  u_regs          spill_base_o         130   30
  u_regs          spill_size_o         130   30
  u_cmd           active_queue_o       240  400
  u_cmd           busy_o               340  440
  u_cmd           cmpl_done_i          100  310
  u_cmd           cmpl_err_i           100  310
  u_cmd           cmpl_o               130   80
  u_cmd           cmpl_ready_i         540  500
  u_cmd           cmpl_valid_o         270  630
  u_cmd           enable_i             110  410
  u_cmd           job_cfg_o            360 1100
  u_cmd           job_end_o            370  780
  u_cmd           job_end_valid_o      210  260
  u_cmd           job_start_o          120  780
  u_cmd           job_stop_o           170 1390
  u_cmd           list_done_i          100  280
  u_cmd           list_start_o         100   90
  u_cmd           pass_done_i          100  400
  u_cmd           pass_start_o         140  980
  u_cmd           pass_strip_o         140  570
  u_cmd           prof_done_i          100  270
  u_cmd           prof_start_o         100  560
  u_cmd           prof_strip_o         180  650
  u_cmd           queue_abort_i        100  560
  u_cmd           queue_busy_o         430  330
  u_cmd           queue_cfg_i          140  670
  u_cmd           queue_resume_i       100   70
  u_cmd           queue_ring_reset_i   220  440
  u_cmd           queue_state_o        130  510
  u_cmd           rd_data_i            570  200
  u_cmd           rd_data_ready_o        -    -
  u_cmd           rd_data_valid_i      210  280
  u_cmd           rd_req_o             800  140
  u_cmd           rd_req_ready_i       120  300
  u_cmd           rd_req_valid_o       250   80
  u_cmd           rst_ni                 -    -
  u_cmd           scratch_base_i       130   30
  u_cmd           scratch_size_i       130   30
  u_cmd           spill_base_i         130   30
  u_cmd           spill_size_i         130   30
  u_cmd           tb_done_i            210  280
  u_cmd           tb_start_o           100  450
  u_cmd           unit_err_i           150  530
  u_cmd           unit_idle_i          680  340
  u_profile       done_o               100  270
  u_profile       err_o                140  520
  u_profile       group_cfg_o          110   40
  u_profile       idle_o               430  330
  u_profile       job_cfg_i            360  770
  u_profile       job_stop_i           170  580
  u_profile       packed_rows_o        130   90
  u_profile       rd_data_i            170  730
  u_profile       rd_data_ready_o      730  140
  u_profile       rd_data_valid_i      170  930
  u_profile       rd_req_o             910  130
  u_profile       rd_req_ready_i       150  330
  u_profile       rd_req_valid_o       430   70
  u_profile       row_o                220   70
  u_profile       row_shift_o          290   70
  u_profile       rst_ni                 -    -
  u_profile       start_i              100  560
  u_profile       strip_i              180  650
  u_profile       tb_row_active_i      480   90
  u_profile       tb_row_code_i        560  300
  u_profile       tb_row_ready_o       120  630
  u_profile       tb_row_shifted_o     280  300
  u_profile       tb_row_valid_i       540  460
  u_profile       threshold_query_o    120  290
  u_profile       threshold_valid_o    100  260
  u_profile       threshold_value_o    130  120
  u_hit_filter    idle_o               230  330
  u_hit_filter    job_cfg_i            360 1040
  u_hit_filter    job_start_i          120  380
  u_hit_filter    job_stop_i           170  740
  u_hit_filter    list_done_o          100  280
  u_hit_filter    list_start_i         100   90
  u_hit_filter    perf_hit_o           100   40
  u_hit_filter    rec_o                460  360
  u_hit_filter    rec_ready_i          820  110
  u_hit_filter    rec_valid_o          130  860
  u_hit_filter    result_i             220 1010
  u_hit_filter    result_ready_o       710  620
  u_hit_filter    result_valid_i       540  780
  u_hit_filter    rst_ni                 -    -
  u_hit_filter    threshold_query_i    120  290
  u_hit_filter    threshold_valid_i    100  260
  u_hit_filter    threshold_value_i    130  120
  u_result_writer cmpl_done_o          100  310
  u_result_writer cmpl_err_o           100  310
  u_result_writer cmpl_i               130   80
  u_result_writer cmpl_ready_o         540  500
  u_result_writer cmpl_valid_i         270  630
  u_result_writer err_o                140  510
  u_result_writer flush_i              100   90
  u_result_writer idle_o               320  340
  u_result_writer job_cfg_i            370  920
  u_result_writer job_start_i          120  780
  u_result_writer job_stop_i           170  830
  u_result_writer rec_count_o          160  180
  u_result_writer rec_i                460  360
  u_result_writer rec_idle_o           280  390
  u_result_writer rec_ready_o          820  110
  u_result_writer rec_valid_i          130  860
  u_result_writer rst_ni                 -    -
  u_result_writer tb_fill_i            130  830
  u_result_writer tb_rec_i             980  360
  u_result_writer tb_rec_ready_o       830  480
  u_result_writer tb_rec_valid_i       390  910
  u_result_writer tb_reserve_i         290  700
  u_result_writer wr_data_o           1030   90
  u_result_writer wr_data_ready_i      110  690
  u_result_writer wr_data_valid_o      860  440
  u_result_writer wr_req_o             650   80
  u_result_writer wr_req_ready_i       130  410
  u_result_writer wr_req_valid_o       120   70
  u_result_writer wr_resp_i            280  120
  u_result_writer wr_resp_ready_o        -    -
  u_result_writer wr_resp_valid_i      330  330
  u_sweep         best_col_o           140  760
  u_sweep         best_o               140  420
  u_sweep         best_row_o           120  750
  u_sweep         ckpt_base_i          100 1150
  u_sweep         ckpt_pages_i         110 1120
  u_sweep         dir_addr_o            80  460
  u_sweep         dir_data_o           340   50
  u_sweep         dir_we_o             360  720
  u_sweep         done_o               110  360
  u_sweep         flush_i              360 1280
  u_sweep         idle_o               470  620
  u_sweep         job_cfg_i            620 1130
  u_sweep         land_data_i          570   50
  u_sweep         land_valid_i         730  720
  u_sweep         pass_i               780 1180
  u_sweep         rd_req_held_i        240 1130
  u_sweep         rd_req_o             140  340
  u_sweep         rd_req_ready_i       950  690
  u_sweep         rd_req_valid_o       600 1030
  u_sweep         rst_ni                80    -
  u_sweep         start_i              490 1180
  u_sweep         tb_row_active_o      490   90
  u_sweep         tb_row_code_o        540  300
  u_sweep         tb_row_ready_i       120  550
  u_sweep         tb_row_shifted_i     280  200
  u_sweep         tb_row_valid_o       510  460
  u_sweep         tb_sel_code_o        140 1310
  u_sweep         tb_sel_o             250 1190
  u_sweep         tb_sub_i             880   40
  u_sweep         words_o              150  520
  u_sweep         wr_data_o            220   80
  u_sweep         wr_data_ready_i      110  680
  u_sweep         wr_data_valid_o      630  500
  u_sweep         wr_err_o             100  270
  u_sweep         wr_req_o             890   90
  u_sweep         wr_req_ready_i       150  500
  u_sweep         wr_req_valid_o       540   80
  u_sweep         wr_resp_i            290   60
  u_sweep         wr_resp_ready_o        -    -
  u_sweep         wr_resp_valid_i      320  410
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

# Port bits of a table row: a single-bit port by name, a bus bit by its
# index (pass_i[142]) and a run of bus bits by its first and last index
# (pass_i[14:20])
proc partition_bits {name} {
  if {[regexp {^\w+$} $name]} {
    return [list $name]
  }
  if {![regexp {^(\w+)\[(0|[1-9][0-9]*)(?::(0|[1-9][0-9]*))?\]$} $name -> bus first last]} {
    error "constraint.sdc: cannot parse partition port $name"
  }
  if {$last eq ""} {
    set last $first
  }
  if {$first > $last} {
    error "constraint.sdc: partition port $name runs backwards"
  }
  set bits {}
  for {set bit $first} {$bit <= $last} {incr bit} {
    lappend bits "$bus\[$bit\]"
  }
  return $bits
}

# Budgets of partition ports, given the name a port has in the partition
# for every instance port of the table
proc partition_delays {port_name} {
  global partition_ports unit_wire_delay clk_period input_min_fraction output_hold
  set reference [partition_clock_pin]
  set budgeted {}
  foreach {instance name arrival need} $partition_ports {
    set ports {}
    foreach bit [partition_bits $name] {
      lappend ports {*}[get_ports -quiet [$port_name $instance $bit]]
    }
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
