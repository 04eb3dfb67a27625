# ============================================================================
# macro_pins.tcl : no via onto macro edge pins, after the power grid
# ============================================================================

# The register files have their signal pins on M4 at one edge, and the
# 128 x 64 view starts its M4 supply rails 0.024 um inside them. A V4 on
# such a pin, or just inside it, puts its M4 pad within spacing of a rail.
# An M5 blockage over the pin column keeps vias off the pins, so that each
# pin is entered on M4 from outside the macro, where the via up is placed.
# An M4 blockage between the pins' inner ends and the macro's own M4
# blockage keeps wires, clock wires among them, from running on past a pin.
# Macros whose rails leave more room (the 32 x 46 and 64 x 64 views start
# them 0.072 um beyond the pins) are left alone, because blockages over the
# ACL's 446 register files held up its route.
set pin_layer   [[ord::get_db_tech] findLayer M4]
set block_layer [[ord::get_db_tech] findLayer M5]
set block       [ord::get_db_block]
set clearance   [ord::microns_to_dbu 0.024]
set reach       [ord::microns_to_dbu 0.100]
set overhang    [ord::microns_to_dbu 0.048]
set blockages   0

foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }

  # Pin shapes in the master's frame. The clock pins (rclk, wclk) lie
  # beyond the last signal pin and carry the type CLOCK in the database, so
  # both types are taken, or the column would stop short of them.
  set width  [$master getWidth]
  set height [$master getHeight]
  set pin_x_min $width
  set pin_x_max 0
  set pin_y_min $height
  set pin_y_max 0
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] ni {SIGNAL CLOCK}} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        if {[$box getTechLayer] ne $pin_layer} {
          continue
        }
        set pin_x_min [expr {min($pin_x_min, [$box xMin])}]
        set pin_x_max [expr {max($pin_x_max, [$box xMax])}]
        set pin_y_min [expr {min($pin_y_min, [$box yMin])}]
        set pin_y_max [expr {max($pin_y_max, [$box yMax])}]
      }
    }
  }
  if {$pin_x_max <= $pin_x_min} {
    continue
  }

  # Room between the pins' inner ends and the nearest supply rail on M4
  set room $width
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] ni {POWER GROUND}} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        if {[$box getTechLayer] ne $pin_layer} {
          continue
        }
        if {$pin_x_min == 0} {
          set room [expr {min($room, [$box xMin] - $pin_x_max)}]
        } else {
          set room [expr {min($room, $pin_x_min - [$box xMax])}]
        }
      }
    }
  }
  if {$room > 2 * $clearance} {
    continue
  }

  # One M4 track beyond the last pins, where access wires turn
  set pin_y_min [expr {max(0, $pin_y_min - $overhang)}]
  set pin_y_max [expr {min($height, $pin_y_max + $overhang)}]

  # Column over the pins, reaching into the macro as far as its own M4
  # blockage starts
  set x_min [expr {$pin_x_min - $clearance}]
  set x_max [expr {$pin_x_max + $clearance}]
  if {$pin_x_min == 0} {
    set x_max [expr {max($x_max, $reach)}]
  }
  if {$pin_x_max == $width} {
    set x_min [expr {min($x_min, $width - $reach)}]
  }

  # To the placed frame
  set origin [$inst getBBox]
  set left   [$origin xMin]
  set bottom [$origin yMin]
  switch [$inst getOrient] {
    R0 {
      set box [list $x_min $pin_y_min $x_max $pin_y_max]
    }
    MX {
      set box [list $x_min [expr {$height - $pin_y_max}] $x_max [expr {$height - $pin_y_min}]]
    }
    MY {
      set box [list [expr {$width - $x_max}] $pin_y_min [expr {$width - $x_min}] $pin_y_max]
    }
    R180 {
      set box [list [expr {$width - $x_max}] [expr {$height - $pin_y_max}] \
                 [expr {$width - $x_min}] [expr {$height - $pin_y_min}]]
    }
    default {
      error "macro_pins.tcl: [$inst getName] is placed [$inst getOrient], which is not handled"
    }
  }
  lassign $box x1 y1 x2 y2
  odb::dbObstruction_create $block $block_layer \
    [expr {$left + $x1}] [expr {$bottom + $y1}] [expr {$left + $x2}] [expr {$bottom + $y2}]
  incr blockages

  # Strip inside the pins on M4, mirrored with the macro
  set inner_min -1
  if {$pin_x_min == 0} {
    set inner_min [expr {$pin_x_max + $clearance}]
    set inner_max $reach
  } elseif {$pin_x_max == $width} {
    set inner_min [expr {$width - $reach}]
    set inner_max [expr {$pin_x_min - $clearance}]
  }
  if {$inner_min >= 0 && $inner_max > $inner_min} {
    if {[$inst getOrient] in {MY R180}} {
      lassign [list [expr {$width - $inner_max}] [expr {$width - $inner_min}]] inner_min inner_max
    }
    odb::dbObstruction_create $block $pin_layer \
      [expr {$left + $inner_min}] [expr {$bottom + $y1}] [expr {$left + $inner_max}] [expr {$bottom + $y2}]
    incr blockages
  }
}

puts "macro_pins.tcl: $blockages blockages over and beside macro pin columns"
