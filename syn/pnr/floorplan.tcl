# PIN ROOM
# Several units have more port bits than the edge of a die sized by their
# cells can hold (pins take every second track of M4 and M5, ten per micron of
# perimeter). For those the utilization is lowered until the core edge holds
# every port bit with a quarter to spare.
set pins_per_micron 10.0
set pin_spare 1.25

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set pins [llength [$block getBTerms]]
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}

set utilization $::env(CORE_UTILIZATION)
set side [expr {sqrt($area * 100.0 / $utilization)}]
set side_for_pins [expr {$pin_spare * $pins / $pins_per_micron / 4.0}]
if {$side_for_pins > $side} {
  set utilization [format %.2f [expr {100.0 * $area / ($side_for_pins * $side_for_pins)}]]
  puts "floorplan: $pins port bits need a core side of [format %.1f $side_for_pins] um,\
    utilization lowered from $::env(CORE_UTILIZATION) to $utilization"
  set ::env(CORE_UTILIZATION) $utilization
}
