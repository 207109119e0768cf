# Notification unit's macros at the die edges, each pin edge facing open die and on the M5 tracks
set stamps {gen_stamps\[%d\].u_stamps.gen_macros.gen_row\[0\].gen_column\[0\].gen_128x64.u_macro}
set store {u_store.gen_macros.gen_row\[0\].gen_column\[%d\].gen_64x64.u_macro}

# Stamp RAMs of cores 0 to 3 on the right edge, pins to the left
foreach core {0 1 2 3} y {6.21 44.01 82.08 120.15} {
  place_macro -macro_name [format $stamps $core] -location [list 163.512 $y] -orientation R0
}

# Cores 4 and 5 along the top edge
place_macro -macro_name [format $stamps 4] -location {60.024 137.16} -orientation R0
place_macro -macro_name [format $stamps 5] -location {100.008 137.16} -orientation R0

# Completion store and cores 6 and 7 on the left edge, mirrored so that the pins face right
place_macro -macro_name [format $store 0] -location {2.2 6.21} -orientation MY
place_macro -macro_name [format $store 1] -location {2.2 38.07} -orientation MY
place_macro -macro_name [format $stamps 6] -location {2.2 70.2} -orientation MY
place_macro -macro_name [format $stamps 7] -location {2.2 108.0} -orientation MY

# M5 kept off the inner side of each pin column. The router dropped vias onto pins from the M5
# track just inside the macro edge, and their M4 patches ran into the ends of the macro's supply
# stripes, which stop 0.024 um from the pins. The blockage reaches from the pins to the macro's M4
# obstruction (0.1 um in), so every pin is entered from the track outside the edge.
set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set m5 [[ord::get_db_tech] findLayer M5]
set pin_depth [expr {round(0.024 * $dbu)}]
set strip_depth [expr {round(0.1 * $dbu)}]

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set box [$inst getBBox]
  switch [$inst getOrient] {
    R0 {
      set x1 [expr {[$box xMin] + $pin_depth}]
      set x2 [expr {[$box xMin] + $strip_depth}]
    }
    MY {
      set x1 [expr {[$box xMax] - $strip_depth}]
      set x2 [expr {[$box xMax] - $pin_depth}]
    }
    default {
      error "[$inst getName]: pin edge unknown for orientation [$inst getOrient]"
    }
  }
  odb::dbObstruction_create $block $m5 $x1 [$box yMin] $x2 [$box yMax]
}
