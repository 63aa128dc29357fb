lassign $argv top netlist sdc ends

foreach lib $env(SYNTH_LIBS) {
  read_liberty $lib
}
set_thread_count [expr {[info exists env(SYNTH_THREADS)] ? $env(SYNTH_THREADS) : 2}]

# The netlist is timed as written, with no further synthesis
read_verilog -top $top $netlist
link_design -as_written $top
read_sdc $sdc

set handle [open $ends r]
set pins [split [string trim [read $handle]] "\n"]
close $handle
foreach pin $pins {
  puts "=== $pin"
  report_checks -to [list $pin]
}
