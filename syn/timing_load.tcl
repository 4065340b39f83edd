# Netlist, libraries and constraints for timing before placement
set netlist $::env(TIMING_NETLIST)
set sdc     $::env(TIMING_SDC)
set libs    $::env(TIMING_LIBS)
set top     $::env(TIMING_TOP)

proc fail {message} {
  puts "timing: error: $message"
  exit 1
}

# Leaf cells on a net, through the hierarchy
proc reset_loads {net_name} {
  set cells {}
  foreach pin [get_pins -quiet -of_objects [get_nets $net_name]] {
    set instance [get_cells -of_objects $pin]
    if {[get_property $instance is_hierarchical]} {
      set inner [get_full_name $instance]/[get_property $pin lib_pin_name]
      set cells [concat $cells [reset_loads $inner]]
    } elseif {[get_property $pin direction] eq "input"} {
      lappend cells $instance
    }
  }
  return $cells
}

# Inputs
foreach path [concat $libs [list $netlist $sdc]] {
  if {![file isfile $path]} {
    fail "missing file $path"
  }
}

foreach lib $libs {
  if {[catch {read_liberty $lib} message]} {
    fail "cannot read $lib: $message"
  }
}
if {[catch {read_verilog $netlist} message]} {
  fail "cannot read $netlist: $message"
}
if {[catch {link_design $top} message]} {
  fail "cannot link $top: $message"
}
if {[catch {read_sdc $sdc} message]} {
  fail "cannot read $sdc: $message"
}
if {[llength [all_clocks]] == 0} {
  fail "no clock defined by $sdc"
}

# The synchronized reset is one unbuffered net to every asynchronous reset
# pin until placement buffers it, so its slew would swamp the report. We time
# data pins only: recovery and removal checks are off, so are the arcs from
# the reset pins through the flops, and the arcs of the synchronizer flops
# (found from the reset input) are disabled, so its slew stays out of the
# logic that also reads the reset. A unit without the synchronizer
# (TIMING_RESET_SYNC 0) takes the reset straight from its ideal input.
sta::set_recovery_removal_checks_enabled 0
set sta_preset_clear_arcs_enabled 0
if {![info exists ::env(TIMING_RESET_SYNC)] || $::env(TIMING_RESET_SYNC)} {
  set sync_cells [reset_loads rst_ni]
  if {[llength $sync_cells] == 0} {
    fail "no reset synchronizer found behind rst_ni"
  }
  foreach cell $sync_cells {
    puts "timing: timing arcs of [get_full_name $cell] disabled"
  }
  set_disable_timing $sync_cells
}
