# Elaboration checks of one build: no latch, no combinational loop, no
# undriven or multiply driven net
yosys -import

set root     $::env(ELAB_ROOT)
set filelist $::env(ELAB_FILELIST)
set top      $::env(ELAB_TOP)
set build    $::env(ELAB_BUILD)
set out      $::env(ELAB_OUT)
set name     [file tail $out]

file mkdir $out

set failed 0

# Report a failed check with its first findings
proc fail_check {check lines} {
  global failed name
  set failed 1
  puts "elab $name: $check"
  foreach line [lrange $lines 0 19] {
    puts "  $line"
  }
  if {[llength $lines] > 20} {
    puts "  ... [expr {[llength $lines] - 20}] more"
  }
}

proc read_lines {path} {
  set handle [open $path r]
  set lines [split [string trim [read $handle]] "\n"]
  close $handle
  return [lsearch -all -inline -not $lines {}]
}

# Platform cells as black boxes. The clock gate maps to the platform's
# gate cell, so the behavioral latch of the wrapper never appears.
read_verilog -lib $root/syn/asap7_cells.v
read_slang -D SYNTHESIS -D UV_ASAP7_CLKGATE -D UV_ASAP7_MACROS \
  -F $filelist --top $top -G Build=$build
hierarchy -check -top $top
yosys proc

# Loops, undriven and multiply driven nets across module boundaries
flatten
tee -q -o $out/check.txt check
set report [read_lines $out/check.txt]

# Latches come from the netlist itself so that each one carries its source
# line. The frontend ties a variable that nothing assigns to x through a
# buffer, so an undriven net shows up as a buffer of a constant x rather than
# as a wire without driver.
select t:\$buf t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr t:fake*
write_rtlil -selected $out/cells.il
select -clear
set latches {}
set xdriven {}
set macros [dict create]
set src ""
set in_buf 0
foreach line [read_lines $out/cells.il] {
  if {[regexp {^  attribute \\src "(.*)"$} $line -> value]} {
    set src $value
  } elseif {[regexp {^  cell (\S+) (\S+)$} $line -> type cell]} {
    if {$type in {$dlatch $adlatch $dlatchsr $sr}} {
      lappend latches "$cell ($type) at $src"
    } elseif {[string match {\\fake*} $type]} {
      dict incr macros [string range $type 1 end]
    }
    set in_buf [expr {$type eq {$buf}}]
    set buf_x 0
    set buf_y ""
  } elseif {$in_buf && [regexp {^    connect \\A (.*)$} $line -> value]} {
    set buf_x [regexp {(^|[ \{])[0-9]+'x+($|[ \}])} $value]
  } elseif {$in_buf && [regexp {^    connect \\Y (.*)$} $line -> value]} {
    set buf_y $value
  } elseif {[regexp {^  end$} $line]} {
    if {$in_buf && $buf_x} {
      lappend xdriven "$buf_y is never assigned"
    }
    set in_buf 0
    set src ""
  }
}

if {[llength $latches] > 0} {
  fail_check "latches found" $latches
}

set loops [lsearch -all -inline -regexp $report {found logic loop|logic loop}]
if {[llength $loops] > 0} {
  set cells [lsearch -all -inline -regexp $report {^\s*cell }]
  fail_check "combinational loop" [concat $loops $cells]
}

set undriven [concat $xdriven [lsearch -all -inline -regexp $report {without driver|no driver}]]
if {[llength $undriven] > 0} {
  fail_check "undriven nets" $undriven
}

set multiple [lsearch -all -inline -regexp $report {multiple conflicting drivers|driven by}]
if {[llength $multiple] > 0} {
  fail_check "multiply driven nets" $multiple
}

set other [lsearch -all -inline -regexp $report {^Warning}]
set other [lsearch -all -inline -regexp -not $other {logic loop|without driver|no driver|conflicting drivers}]
if {[llength $other] > 0} {
  fail_check "other check findings" $other
}

dict for {type count} $macros {
  puts "elab $name: $count x $type"
}

if {$failed} {
  exit 1
}
puts "elab $name: no latch, no combinational loop, no undriven or multiply driven net"
