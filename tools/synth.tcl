# usage: gatesyn synth.tcl TOP FILE_LIST SDC OUT_DIR [NAME=VALUE ..]
lassign $argv top file_list sdc out_dir
set parameters [lrange $argv 4 end]
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# source list, as the simulators read -F files
proc read_list {list_file} {
  set dir [file dirname $list_file]
  set handle [open $list_file]
  set words [regsub -all -line {(//|#).*$} [read $handle] {}]
  close $handle
  set nested ""
  foreach word $words {
    if {$nested ne ""} {
      read_list [expr {$nested eq "-F" ? [file join $dir $word] : $word}]
      set nested ""
    } elseif {$word in {-F -f}} {
      set nested $word
    } elseif {[string match +incdir+* $word]} {
      foreach include [lrange [split $word +] 2 end] {
        if {$include ne ""} { read_rtl -include [file join $dir $include] }
      }
    } elseif {[string match -G?* $word]} {
      read_rtl -parameter [string range $word 2 end]
    } elseif {[string match -D?* $word]} {
      read_rtl -define [string range $word 2 end]
    } else {
      read_rtl [file join $dir $word]
    }
  }
}

# slow corner, registers first for the time unit, macros last
foreach name {SEQ_RVT_SS_nldm_220123.lib AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
              OA_RVT_SS_nldm_211120.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  read_liberty $lib_dir/asap7sc7p5t_$name
}
foreach macro [lsort [glob $lib_dir/fake*.lib]] {
  read_liberty $macro
  read_rtl -blackbox [file rootname [file tail $macro]]
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# registers keep the polarity of the source, for the equivalence check
set_design_rules -same_polarity

if {[info exists ::env(NUM_CORES)]} {
  set_thread_count $::env(NUM_CORES)
}

foreach parameter $parameters {
  read_rtl -parameter $parameter
}

# Submodules proved by jobs of their own stay black boxes. Each set of parameters gets a box name
# of its own, because the equivalence checker reads no parameters on instances.
if {[info exists ::env(SYNTH_BOXES)] && $::env(SYNTH_BOXES) ne ""} {
  read_rtl -boxes_by_parameters
  foreach module $::env(SYNTH_BOXES) {
    read_rtl -blackbox $module
  }
}
read_rtl -top $top
read_rtl -define LUB_RAM_MACROS

# the RAM wrappers map arrays over 4096 bits to the macros; any other such array stops the run
set_memory_limit 4096
read_list $file_list
set_reset_inputs {rst_ni presetn_i}
read_sdc $sdc
# inner stages for the equivalence check
if {[info exists ::env(SYNTH_STAGES)]} {
  synthesize -effort medium -stages $::env(SYNTH_STAGES)
} else {
  synthesize -effort medium
}

file mkdir $out_dir
report_results > $out_dir/$top.results.txt
report_cell_usage > $out_dir/$top.cells.txt
report_checks -path_count 20 > $out_dir/$top.paths.txt
report_checks -path_count 1000000 -slack_max 0 -format end > $out_dir/$top.endpoints.txt
report_estimate -path_count 4 > $out_dir/$top.estimate.txt
report_memories > $out_dir/$top.memories.txt

# worst path into each top-level instance, arrays of instances taken together, and into the outputs
set units {}
foreach cell [get_cells *] {
  if {[regexp {^([^.\[]+)(\[[^.]*\])?\.} [get_full_name $cell] -> unit index]} {
    dict set units $unit [expr {$index eq "" ? "$unit.*" : "$unit\\\[*"}]
  }
}
set units_file $out_dir/$top.units.txt
report_checks -path_count 1 -to [all_outputs] -format end > $units_file
foreach unit [lsort [dict keys $units]] {
  report_checks -path_count 1 -to [dict get $units $unit] -format end >> $units_file
}
write_netlist $out_dir/$top.v
