# Keep every unit under the top as its own module, so the area report can
# charge each standard cell to one unit. Units are flattened inside.
setattr -mod -set keep_hierarchy 1 $::env(DESIGN_NAME)/c:* %M

proc selected {args} {
  return [split [string trim [tee -q -s result.string select -list {*}$args]] "\n"]
}

# Inputs of the top that drive a wire through connections alone, or nothing
# when a cell drives any part of it
proc passed_inputs {top wire} {
  set seen [list $wire]
  set frontier [list $wire]
  set inputs {}
  while {[llength $frontier] > 0} {
    set next {}
    foreach net $frontier {
      if {[llength [selected $net %ci1 $top/c:* %i]] > 0} {
        return {}
      }
      foreach driver [selected $net %ci1 $net %d] {
        if {$driver in $seen} {
          continue
        }
        lappend seen $driver
        if {[llength [selected $driver $top/i:* %i]] > 0} {
          lappend inputs $driver
        } else {
          lappend next $driver
        }
      }
    }
    set frontier $next
  }
  return $inputs
}

# Partition without the units of UV_CUT. Every connection of a cut instance
# becomes a port named <instance>__<port>. A port that only passes a signal
# from one cut unit to another, or passes on the clock, is no partition port
# and is removed with the input behind it when nothing else reads that input.
# So is an output of the module that a cut unit drives through connections
# alone (the traceback engine's write channel comes straight from its sweep).
# The module's own inputs stay even when nothing reads them any more, because
# the constraints tell the partitions apart by them.
if {[info exists ::env(UV_CUT)] && [llength $::env(UV_CUT)] > 0} {
  set top $::env(DESIGN_NAME)
  set cut_cells {}
  set cut_ports {}
  foreach instance $::env(UV_CUT) {
    if {[llength [selected $top/$instance]] != 1} {
      log -stderr "keep_units: no instance $instance in $top"
      exit 1
    }
    lappend cut_cells $top/$instance
    lappend cut_ports $top/x:${instance}__*
  }
  expose -evert -sep __ {*}$cut_cells
  hierarchy -top $top
  opt_clean

  set passed {}
  set cut_names [selected {*}$cut_ports %%]
  foreach port [selected $top/o:*] {
    set drivers [passed_inputs $top $port]
    if {[llength $drivers] == 0} {
      continue
    }
    if {$port ni $cut_names} {
      set own [lmap driver $drivers {expr {$driver ni $cut_names ? $driver : [continue]}}]
      if {[llength $own] > 0} {
        continue
      }
    }
    log "keep_units: $port passes on [join $drivers {, }], removed"
    delete -output $port
    lappend passed {*}$drivers
  }
  opt_clean -purge
  foreach port [lsort -unique $passed] {
    if {$port in $cut_names && [llength [selected $port %co1 $port %d]] == 0} {
      log "keep_units: input $port has no load left, removed"
      delete -input $port
    }
  }
  opt_clean
  log "keep_units: ports of $top: [llength [selected $top/x:*]]"
}
