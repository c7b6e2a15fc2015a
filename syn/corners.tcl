# worst slack of the routed layout at each corner, and its area
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_1_fill.sdc
set_propagated_clock [all_clocks]
set sta_recovery_removal_checks_enabled 1
if {[file exists $::env(RESULTS_DIR)/6_final.spef]} {
  read_spef $::env(RESULTS_DIR)/6_final.spef
  puts "parasitics extracted"
} else {
  estimate_parasitics -placement
  puts "parasitics estimated from placement, as the extraction gave none"
}

# crossings between the core and the register clock
set clocks [lsort [lmap clock [all_clocks] {get_name $clock}]]
puts "begin clocks\n$clocks\nend clocks"
set crossings {}
if {"apb_clk" in $clocks} {
  set crossings {apb_clk core_clk core_clk apb_clk}
}

foreach corner $::env(CORNERS) {
  foreach {check kind} {setup -max_delay hold -min_delay recovery -recovery removal -removal} {
    puts "begin corner $corner $check"
    report_check_types $kind -format end -corner $corner -digits 1
    puts "end corner $corner $check"
  }
  foreach {from to} $crossings {
    puts "begin corner $corner $from to $to"
    report_checks -from [get_clocks $from] -to [get_clocks $to] -path_delay min_max -format end \
      -group_path_count 3 -corner $corner -digits 1
    puts "end corner $corner $from to $to"
  }
}
puts "begin area"
report_design_area
puts "end area"
