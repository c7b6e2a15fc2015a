# The register-file and RAM macros have their pins on M4 along one edge, on a pitch of three M4
# tracks, and their M4 power straps begin 0.096 um inside that edge. A via centred on a pin brings
# its M4 enclosure to within 0.055 um of a strap (0.061 um on the register files), where M4 keeps
# 0.072 um from wide metal. Each placed macro is therefore moved by less than one track until its
# pin edge lies on an M5 track and every pin centre on an M4 track, so that vias sit on the macro
# edge, 0.073 um from the straps.
set block [ord::get_db_block]

proc track_pattern {block layer_name axis} {
  set grid [$block findTrackGrid [[ord::get_db_tech] findLayer $layer_name]]
  set lines [expr {$axis eq "x" ? [$grid getGridX] : [$grid getGridY]}]
  return [list [lindex $lines 0] [expr {[lindex $lines 1] - [lindex $lines 0]}]]
}

proc snap_shift {value origin step} {
  set offset [expr {($value - $origin) % $step}]
  return [expr {$offset == 0 ? 0 : $step - $offset}]
}

lassign [track_pattern $block M5 x] x_origin x_step
lassign [track_pattern $block M4 y] y_origin y_step

set moved 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set pin_box ""
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] eq "SIGNAL"} {
      set pin_box [$iterm getBBox]
      break
    }
  }
  if {$pin_box eq ""} {
    continue
  }

  # pin edge on the macro boundary
  set inst_box [$inst getBBox]
  if {[$pin_box xMax] == [$inst_box xMax]} {
    set pin_x [$pin_box xMax]
  } else {
    set pin_x [$pin_box xMin]
  }
  set pin_y [expr {([$pin_box yMin] + [$pin_box yMax]) / 2}]
  lassign [$inst getLocation] x y

  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {$x + [snap_shift $pin_x $x_origin $x_step]}] \
    [expr {$y + [snap_shift $pin_y $y_origin $y_step]}]
  $inst setPlacementStatus $status
  incr moved
}
puts "aligned $moved macros to the M4 and M5 tracks"
