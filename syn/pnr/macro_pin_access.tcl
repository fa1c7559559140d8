# Macro pin access

# Block M5 over the column of M4 pins of each memory macro. The macros' M4 supply rails end 24 nm
# inside the pins, so an M5 via dropped onto a pin breaks spacing to them. With M5 blocked there,
# the router leaves each pin on M4 and turns up outside the macro.
set block [ord::get_db_block]
set tech_layer [[[ord::get_db] getTech] findLayer M5]
set margin [ord::microns_to_dbu 0.06]
set macro_count 0

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }

  # Collect the M4 signal pin shapes as placed
  set transform [$inst getTransform]
  set columns [dict create]
  foreach mterm [[$inst getMaster] getMTerms] {
    if {[$mterm getSigType] in {POWER GROUND}} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        if {[$box getTechLayer] eq "NULL" || [[$box getTechLayer] getName] ne "M4"} {
          continue
        }
        set rect [$box getBox]
        $transform apply $rect
        set key [$rect xMin]
        if {[dict exists $columns $key]} {
          lassign [dict get $columns $key] x_high y_low y_high
          dict set columns $key [list [expr {max($x_high, [$rect xMax])}] \
            [expr {min($y_low, [$rect yMin])}] [expr {max($y_high, [$rect yMax])}]]
        } else {
          dict set columns $key [list [$rect xMax] [$rect yMin] [$rect yMax]]
        }
      }
    }
  }

  # Cover each pin column on M5 with a little to spare
  dict for {x_low column} $columns {
    lassign $column x_high y_low y_high
    odb::dbObstruction_create $block $tech_layer [expr {$x_low - $margin}] [expr {$y_low - $margin}] \
      [expr {$x_high + $margin}] [expr {$y_high + $margin}]
  }
  incr macro_count
}
puts "macro_pin_access: M5 blocked over the pin columns of $macro_count macros"
