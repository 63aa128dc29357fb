# Power of the synthesized top from the switching activity of one gate-level run
foreach name {POWER_LIBERTY POWER_NETLIST POWER_ACTIVITY POWER_REPORT} {
  if {![info exists env($name)]} {
    puts "power: $name is not set"
    exit 1
  }
}
set script_dir [file dirname [file normalize [info script]]]
fconfigure stdout -buffering line

proc step {name script} {
  set start [clock milliseconds]
  uplevel 1 $script
  puts [format "power: step %s %.1f s" $name [expr {([clock milliseconds] - $start) / 1000.0}]]
}

# SLOW CORNER, AS IN SYNTHESIS
step read_liberty {
  foreach lib $env(POWER_LIBERTY) {
    read_liberty $lib
  }
}

# DESIGN AND CLOCK
step read_verilog { read_verilog $env(POWER_NETLIST) }
step link_design { link_design avp_top }
read_sdc [file join $script_dir .. avp.sdc]

# DELAYS AND CLOCK ARRIVALS
# report_power would find both itself. They are found here to time them apart
# from the power of the instances, and they do not depend on the activity.
step find_delays { sta::find_delays }
step find_arrivals { report_worst_slack -max > $env(POWER_REPORT).slack }

# ACTIVITY
step read_saif { read_saif -scope avp_top $env(POWER_ACTIVITY) }
step report_activity_annotation { report_activity_annotation > $env(POWER_REPORT).annotation }

# POWER
step report_power { report_power -digits 6 > $env(POWER_REPORT) }
