# ============================================================================
# macro_pins.tcl : pin access of the register file macros
# ============================================================================

# The register file macros leave their M4 obstruction open between the pins
# and the ends of their own M4 power rails, 24 nm inside the pin edge. A via
# dropped from M5 onto a pin there puts its M4 enclosure within spacing of a
# rail end. Each macro is moved by less than one M5 pitch so that its pins
# fall midway between two M5 tracks, and M5 is blocked over the open strip,
# so the router reaches every pin along M4 from outside the macro.
set tech  [ord::get_db_tech]
set block [ord::get_db_block]
set m5    [$tech findLayer M5]
set xs    [[$block findTrackGrid $m5] getGridX]
set origin [lindex $xs 0]
set pitch  [expr {[lindex $xs 1] - $origin}]
set depth  [expr {round(0.1 * [$tech getDbUnitsPerMicron])}]

foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock] || ![string match fakeregfile_* [$master getName]]} {
    continue
  }

  set pin ""
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] eq "SIGNAL"} {
      set pin [$iterm getBBox]
      break
    }
  }
  if {$pin eq ""} {
    continue
  }

  # pins midway between M5 tracks
  set center [expr {([$pin xMin] + [$pin xMax]) / 2}]
  set shift  [expr {$pitch / 2 - ($center - $origin) % $pitch}]
  lassign [$inst getLocation] x y
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {$x + $shift}] $y
  $inst setPlacementStatus $status

  # M5 blockage over the open strip
  set box [$inst getBBox]
  set pin [$iterm getBBox]
  if {[$pin xMin] == [$box xMin]} {
    set left  [$pin xMax]
    set right [expr {[$box xMin] + $depth}]
  } else {
    set left  [expr {[$box xMax] - $depth}]
    set right [$pin xMin]
  }
  odb::dbObstruction_create $block $m5 $left [$box yMin] $right [$box yMax]
}
