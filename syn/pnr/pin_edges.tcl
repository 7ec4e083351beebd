# Pin edges of the macros

# Find the pin column of each macro and the side it faces
set block [ord::get_db_block]
set layer [[[ord::get_db] getTech] findLayer M5]
set reach [ord::microns_to_dbu 0.1]
set spacing [ord::microns_to_dbu 0.072]

# Collect the supply wires on M5
set supply_boxes {}
foreach net [$block getNets] {
  if {[$net getSigType] ni {POWER GROUND}} {
    continue
  }
  foreach swire [$net getSWires] {
    foreach wire [$swire getWires] {
      if {![$wire isVia] && [[$wire getTechLayer] getName] eq "M5"} {
        lappend supply_boxes [list [$wire xMin] [$wire yMin] [$wire xMax] [$wire yMax]]
      }
    }
  }
}

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set xs {}
  set ys {}
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] ni {SIGNAL CLOCK}} {
      continue
    }
    set box [$iterm getBBox]
    lappend xs [$box xMin] [$box xMax]
    lappend ys [$box yMin] [$box yMax]
  }
  if {[llength $xs] == 0} {
    continue
  }
  set x0 [tcl::mathfunc::min {*}$xs]
  set x1 [tcl::mathfunc::max {*}$xs]
  set y0 [tcl::mathfunc::min {*}$ys]
  set y1 [tcl::mathfunc::max {*}$ys]
  if {$x1 - $x0 > $y1 - $y0} {
    error "pin edges: [$inst getName] has its pins along a horizontal edge"
  }
  set y0 [expr {$y0 - $reach}]
  set y1 [expr {$y1 + $reach}]
  set outline [$inst getBBox]
  if {$x0 - [$outline xMin] < [$outline xMax] - $x1} {
    set x0 [expr {$x0 - $reach}]
  } else {
    set x1 [expr {$x1 + $reach}]
  }

  # Leave out a supply stripe that crosses the pin column, with its spacing
  # The stripe already keeps signal wires off the part it covers, and a blockage over it counts as
  # a short.
  foreach box $supply_boxes {
    lassign $box wire_x0 wire_y0 wire_x1 wire_y1
    if {$wire_x0 >= $x1 + $spacing || $wire_x1 <= $x0 - $spacing
        || $wire_y0 >= $y1 || $wire_y1 <= $y0} {
      continue
    }
    if {$wire_x0 + $wire_x1 < $x0 + $x1} {
      set x0 [expr {max($x0, $wire_x1 + $spacing)}]
    } else {
      set x1 [expr {min($x1, $wire_x0 - $spacing)}]
    }
  }
  if {$x1 <= $x0} {
    puts "pin edge [$inst getName]: covered by a supply stripe"
    continue
  }

  # Keep M5 off the pins and the first 0.1 um in front of them
  odb::dbObstruction_create $block $layer $x0 $y0 $x1 $y1
  puts [format "pin edge %s: no M5 in (%.3f %.3f) - (%.3f %.3f)" [$inst getName] \
    [ord::dbu_to_microns $x0] [ord::dbu_to_microns $y0] \
    [ord::dbu_to_microns $x1] [ord::dbu_to_microns $y1]]
}
