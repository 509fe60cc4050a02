# MACROS ON THE TRACK GRID
# The macro placer puts a macro on the placement grid only. A register-file pin is a 24 nm
# square, so a pin that lies between two tracks has no legal way in for the router. Each
# macro is moved by less than one pitch, so that the centre of its first pin sits on a track
# of the pin layer and on a track of the layer above it.

proc track_snap {block layer_name coordinate axis} {
  set layer [[ord::get_db_tech] findLayer $layer_name]
  set grid [$block findTrackGrid $layer]
  if {$axis eq "y"} {
    set lines [$grid getGridY]
  } else {
    set lines [$grid getGridX]
  }
  if {[llength $lines] < 2} {
    error "macro_snap: layer $layer_name has no $axis tracks"
  }
  set origin [lindex $lines 0]
  set step [expr {[lindex $lines 1] - $origin}]
  set index [expr {round(double($coordinate - $origin) / $step)}]
  return [expr {$origin + $index * $step - $coordinate}]
}

set block [ord::get_db_block]
set moved 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }

  # First signal pin of the macro and its layer
  set pin_box {}
  set pin_layer {}
  foreach iterm [$inst getITerms] {
    set mterm [$iterm getMTerm]
    if {[$mterm getSigType] ne "SIGNAL"} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        set pin_layer [[$box getTechLayer] getName]
        break
      }
      break
    }
    set pin_box [$iterm getBBox]
    break
  }
  if {$pin_layer eq ""} {
    continue
  }

  # The layer above crosses the pin layer, so one axis snaps to each
  set tech [ord::get_db_tech]
  set level [[$tech findLayer $pin_layer] getRoutingLevel]
  set upper [[$tech findRoutingLayer [expr {$level + 1}]] getName]
  set centre_x [expr {([$pin_box xMin] + [$pin_box xMax]) / 2}]
  set centre_y [expr {([$pin_box yMin] + [$pin_box yMax]) / 2}]
  if {[[$tech findLayer $pin_layer] getDirection] eq "HORIZONTAL"} {
    set shift_y [track_snap $block $pin_layer $centre_y y]
    set shift_x [track_snap $block $upper $centre_x x]
  } else {
    set shift_x [track_snap $block $pin_layer $centre_x x]
    set shift_y [track_snap $block $upper $centre_y y]
  }

  lassign [$inst getLocation] x y
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {$x + $shift_x}] [expr {$y + $shift_y}]
  $inst setPlacementStatus $status
  incr moved
}
puts "macro_snap: $moved macros on the track grid"
