# worst slack of the routed layout at each corner, and its area
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_1_fill.sdc
set_propagated_clock [all_clocks]
if {[file exists $::env(RESULTS_DIR)/6_final.spef]} {
  read_spef $::env(RESULTS_DIR)/6_final.spef
  puts "parasitics extracted"
} else {
  estimate_parasitics -placement
  puts "parasitics estimated from placement, as the extraction gave none"
}

foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    puts "begin corner $corner $check"
    report_checks -path_delay $delay -corner $corner -format end -group_path_count 3 -digits 1
    puts "end corner $corner $check"
  }
}
puts "begin area"
report_design_area
puts "end area"
