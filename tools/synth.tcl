lassign $argv top filelist sdc out
set parameters [lrange $argv 4 end]
file mkdir $out

# SOURCES FROM THE FILE LIST
set sources {}
set includes {}
set handle [open $filelist r]
foreach line [split [read $handle] "\n"] {
  regsub {//.*$} $line {} line
  foreach word $line {
    if {[string match +incdir+* $word]} {
      foreach folder [split [string range $word 8 end] +] {
        if {$folder ne ""} { lappend includes $folder }
      }
    } elseif {![string match -* $word] && ![string match +* $word]} {
      lappend sources $word
    }
  }
}
close $handle

# LIBRARIES
foreach lib $env(SYNTH_LIBS) {
  read_liberty $lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_thread_count [expr {[info exists env(SYNTH_THREADS)] ? $env(SYNTH_THREADS) : 4}]

# DESIGN
# The RAM wrappers take the PDK macros, whose cells come from their Liberty files.
set options [list -top $top -define AVP_RAM_MACROS=1]
foreach folder $includes {
  lappend options -include $folder
}
foreach parameter $parameters {
  lappend options -parameter $parameter
}
read_rtl {*}$options {*}$sources
set_reset_inputs rst_n
set_design_rules -same_polarity
read_sdc $sdc

# SYNTHESIS
set effort [expr {[info exists env(SYNTH_EFFORT)] ? $env(SYNTH_EFFORT) : "medium"}]
set seed [expr {[info exists env(SYNTH_SEED)] ? $env(SYNTH_SEED) : 0}]
puts "synth: seed $seed"
if {[info exists env(SYNTH_STAGES)] && $env(SYNTH_STAGES)} {
  synthesize -effort $effort -seed $seed -stages $out/stages
} else {
  synthesize -effort $effort -seed $seed
}

# REPORTS
report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_worst_slack -max > $out/worst_slack.txt
report_checks -group_count 5000 -format end > $out/paths_end.txt
report_checks -group_count 10 > $out/paths.txt
# Paths from an input port to an output port, with no register between
report_checks -from [all_inputs -no_clocks] -to [all_outputs] -format end -group_count 1000 > $out/paths_port_to_port.txt
report_estimate -path_count 4 > $out/estimate.txt
report_memories > $out/memories.txt
write_netlist $out/$top.v
