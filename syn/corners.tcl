# worst slack of the routed layout at each corner
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_1_fill.sdc
set_propagated_clock [all_clocks]
if {[file exists $::env(RESULTS_DIR)/6_final.spef]} {
  read_spef $::env(RESULTS_DIR)/6_final.spef
} else {
  estimate_parasitics -placement
  puts "parasitics estimated from placement, as the extraction gave none"
}

foreach corner $::env(CORNERS) {
  puts "corner $corner setup"
  report_checks -path_delay max -corner $corner -format end -group_path_count 3 -digits 1
  puts "corner $corner hold"
  report_checks -path_delay min -corner $corner -format end -group_path_count 3 -digits 1
}
