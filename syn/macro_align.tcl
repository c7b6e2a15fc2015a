# The register-file and RAM macros have their pins on M4 along one edge, on a pitch of three M4
# tracks. Each placed macro keeps its orientation and is moved by less than one track, so that
# every pin centre lies on an M4 track and on an M5 track, where the router reaches it without
# jogs.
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
  set pin_x [expr {([$pin_box xMin] + [$pin_box xMax]) / 2}]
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
