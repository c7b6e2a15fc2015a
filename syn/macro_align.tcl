# The register-file and RAM macros have their pins on M4 along one edge, on a pitch of three M4
# tracks. On fakeregfile_128x64 and fakeram7_256x256 the M4 power straps begin one spacing inside
# the pins, and a via centred on a pin reaches past it to within 0.013 um of a strap. Each placed
# macro is therefore moved by less than one track until its pin edge lies on an M5 track and every
# pin centre on an M4 track, so that vias sit on the macro edge with their M4 enclosure inside the
# pin.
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
