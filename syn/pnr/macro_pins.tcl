# Block M5 over the signal pin column of every macro, so that its pins are
# reached on M4 from outside the macro. The RAM macros' M4 pins sit 0.024 um
# from the ends and sides of their own wide M4 supply straps, where the M4
# landing of a via on a pin breaks spacing.
set block [ord::get_db_block]
set m5 [[ord::get_db_tech] findLayer M5]
set outside [ord::microns_to_dbu 0.048]
set inside [ord::microns_to_dbu 0.1]

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set box [$inst getBBox]
  set pin_x0 [$box xMax]
  set pin_x1 [$box xMin]
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] in {POWER GROUND}} {
      continue
    }
    set pin [$iterm getBBox]
    set pin_x0 [expr {min($pin_x0, [$pin xMin])}]
    set pin_x1 [expr {max($pin_x1, [$pin xMax])}]
  }

  # pins on one vertical edge only
  if {$pin_x0 == [$box xMin]} {
    set x0 [expr {$pin_x0 - $outside}]
    set x1 [expr {$pin_x1 + $inside}]
  } elseif {$pin_x1 == [$box xMax]} {
    set x0 [expr {$pin_x0 - $inside}]
    set x1 [expr {$pin_x1 + $outside}]
  } else {
    puts "macro_pins: [$inst getName] has no pin column on a vertical edge"
    continue
  }
  odb::dbObstruction_create $block $m5 $x0 [$box yMin] $x1 [$box yMax]
  puts "macro_pins: [$inst getName] [$inst getOrient] M5 blocked from [ord::dbu_to_microns $x0] to [ord::dbu_to_microns $x1] um"
}
