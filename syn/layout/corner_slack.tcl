source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

# PARASITICS OF THE ROUTED NETS
set spef $::env(RESULTS_DIR)/6_final.spef
if { ![file exists $spef] } {
  error "no extracted parasitics in $spef, so the routed slack cannot be read"
}
read_spef $spef

# WORST SLACK OF EACH CORNER
foreach corner $::env(CORNERS) {
  set setup [worst_slack -corner $corner -max]
  set hold [worst_slack -corner $corner -min]
  puts [format "corner %s setup %.2f hold %.2f" $corner $setup $hold]
}
