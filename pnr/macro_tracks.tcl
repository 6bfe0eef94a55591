# MACRO PIN EDGES
# A macro whose pins are short stubs on its left or right edge is moved
# sideways, by less than one track, until that edge lies on a track of the
# routing layer above the pins. Off that grid, a track falls within the pin
# stubs, and a via there reaches past the stub towards the macro's own rails.
# The track on the edge is then blocked along the macro, so the pins are
# entered by wires on their own layer from vias outside, as on a macro whose
# own obstruction covers its pins.
set block [ord::get_db_block]
set tech [[ord::get_db] getTech]

foreach inst [$block getInsts] {
  if {![$inst isBlock]} {
    continue
  }
  set box [$inst getBBox]
  set left [$box xMin]
  set right [$box xMax]

  # Pin edge
  set edges {}
  set pin_layer ""
  set pin_boxes {}
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] in {POWER GROUND}} {
      continue
    }
    foreach mpin [[$iterm getMTerm] getMPins] {
      foreach geometry [$mpin getGeometry] {
        set pin_layer [$geometry getTechLayer]
        lappend pin_boxes $geometry
      }
    }
    set pin_box [$iterm getBBox]
    if {[$pin_box xMin] == $left} {
      dict set edges $left 1
    } elseif {[$pin_box xMax] == $right} {
      dict set edges $right 1
    }
  }
  if {[dict size $edges] != 1 || $pin_layer eq ""} {
    continue
  }
  set edge [lindex [dict keys $edges] 0]

  # Pins under the macro's own obstruction are entered from outside already.
  set covered 0
  foreach obstruction [[$inst getMaster] getObstructions] {
    if {[$obstruction getTechLayer] ne $pin_layer} {
      continue
    }
    foreach pin_box $pin_boxes {
      if {[$obstruction xMin] < [$pin_box xMax] && [$pin_box xMin] < [$obstruction xMax]
          && [$obstruction yMin] < [$pin_box yMax] && [$pin_box yMin] < [$obstruction yMax]} {
        set covered 1
      }
    }
  }
  if {$covered} {
    continue
  }

  # Nearest track above
  set upper [$tech findRoutingLayer [expr {[$pin_layer getRoutingLevel] + 1}]]
  if {$upper eq "NULL" || [$upper getDirection] ne "VERTICAL"} {
    continue
  }
  set nearest ""
  foreach track [[$block findTrackGrid $upper] getGridX] {
    if {$nearest eq "" || abs($track - $edge) < abs($nearest - $edge)} {
      set nearest $track
    }
  }
  set shift [expr {$nearest - $edge}]
  if {$shift != 0} {
    lassign [$inst getLocation] x y
    set status [$inst getPlacementStatus]
    $inst setPlacementStatus PLACED
    $inst setLocation [expr {$x + $shift}] $y
    $inst setPlacementStatus $status
  }

  # Edge track
  set half [expr {[$upper getWidth] / 2}]
  odb::dbObstruction_create $block $upper [expr {$nearest - $half}] [$box yMin] \
    [expr {$nearest + $half}] [$box yMax]
}
