# Power of the synthesized top from the switching activity of one gate-level run
foreach name {POWER_NETLIST POWER_ACTIVITY POWER_REPORT} {
  if {![info exists env($name)]} {
    puts "power: $name is not set"
    exit 1
  }
}
set script_dir [file dirname [file normalize [info script]]]
set lib_dir $env(FLOW_HOME)/platforms/asap7/lib/NLDM

# SLOW CORNER, AS IN SYNTHESIS
foreach lib {
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
  fakeram7_256x32.lib
  fakeregfile_128x64.lib
} {
  read_liberty $lib_dir/$lib
}

# DESIGN AND CLOCK
read_verilog $env(POWER_NETLIST)
link_design avp_top
read_sdc [file join $script_dir .. avp.sdc]

# ACTIVITY
read_saif -scope avp_top $env(POWER_ACTIVITY)
report_activity_annotation > $env(POWER_REPORT).annotation

# POWER
report_power -digits 6 > $env(POWER_REPORT)
