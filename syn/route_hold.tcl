# Hold is repaired once more on the extracted routes, because the detailed route can take more than
# the margin of the repair on the global routes at a macro pin. The nets of every cell that the
# repair adds, removes, resizes or moves lose their wires and are routed again.
set block [ord::get_db_block]

proc cell_states {block} {
  set states [dict create]
  foreach inst [$block getInsts] {
    set nets {}
    foreach iterm [$inst getITerms] {
      set net [$iterm getNet]
      if {$net ne "NULL" && [$net getSigType] ni {POWER GROUND}} {
        lappend nets [$net getName]
      } else {
        lappend nets ""
      }
    }
    dict set states [$inst getName] [list [[$inst getMaster] getName] [$inst getLocation] $nets]
  }
  return $states
}

# parasitics of the routes
define_process_corner -ext_model_index 0 X
log_cmd extract_parasitics -ext_model_file $::env(RCX_RULES)
log_cmd write_spef $::env(RESULTS_DIR)/5_2_route_hold.spef
log_cmd read_spef $::env(RESULTS_DIR)/5_2_route_hold.spef
puts "worst slack of the routes before the repair"
report_worst_slack -max -digits 1
report_worst_slack -min -digits 1

# repair and legal placement
set_dont_use $::env(DONT_USE_CELLS)
set before [cell_states $block]
log_cmd global_route -start_incremental
log_cmd repair_timing -hold -hold_margin $::env(ROUTE_HOLD_SLACK_MARGIN) -verbose
log_cmd detailed_placement
log_cmd global_route -end_incremental
set after [cell_states $block]

# nets to route again
proc touch {touched_name nets} {
  upvar 1 $touched_name touched
  foreach net $nets {
    if {$net ne ""} {
      dict set touched $net 1
    }
  }
}

set touched [dict create]
set added 0
set changed 0
set removed 0
dict for {name state} $after {
  lassign $state master location nets
  if {![dict exists $before $name]} {
    incr added
    touch touched $nets
    continue
  }
  lassign [dict get $before $name] old_master old_location old_nets
  if {$master ne $old_master || $location ne $old_location} {
    incr changed
    touch touched $nets
    touch touched $old_nets
    continue
  }
  foreach net $nets old_net $old_nets {
    if {$net ne $old_net} {
      touch touched [list $net $old_net]
    }
  }
}
dict for {name state} $before {
  if {![dict exists $after $name]} {
    incr removed
    touch touched [lindex $state 2]
  }
}
set unrouted 0
foreach name [dict keys $touched] {
  set net [$block findNet $name]
  if {$net eq "NULL"} {
    continue
  }
  set wire [$net getWire]
  if {$wire ne "NULL"} {
    odb::dbWire_destroy $wire
    incr unrouted
  }
}
puts "hold repair on the routes: $added cells added, $changed resized or moved, $removed removed,\
  [dict size $touched] nets touched, $unrouted of them unrouted"

# route of the touched nets
if {[dict size $touched] > 0} {
  log_cmd detailed_route {*}$::all_args
}
