# PIN ROOM
# Several units have more port bits than the edge of a die sized by their
# cells can hold. For those the utilization is lowered until the core edge
# holds every port bit with a quarter to spare. Pins go on the layers that the
# pin placer is given (PAC_PIN_LAYERS_H and _V), horizontal ones on the left and right edges and
# vertical ones on the top and bottom, one every PAC_PIN_SPACING tracks.
set pin_spare 1.25

set tech [ord::get_db_tech]
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set spacing $::env(PAC_PIN_SPACING)
set pins_per_micron 0.0
foreach {layers pitch} [list $::env(PAC_PIN_LAYERS_H) getPitchY $::env(PAC_PIN_LAYERS_V) getPitchX] {
  foreach name $layers {
    set layer [$tech findLayer $name]
    set pins_per_micron [expr {$pins_per_micron + 2.0 * $dbu / ([$layer $pitch] * $spacing)}]
  }
}

set pins [llength [$block getBTerms]]
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}

set utilization $::env(CORE_UTILIZATION)
set side [expr {sqrt($area * 100.0 / $utilization)}]
set side_for_pins [expr {$pin_spare * $pins / $pins_per_micron}]
if {$side_for_pins > $side} {
  set utilization [format %.2f [expr {100.0 * $area / ($side_for_pins * $side_for_pins)}]]
  puts "floorplan: $pins port bits at [format %.1f $pins_per_micron] per micron of side need a core side of\
    [format %.1f $side_for_pins] um, utilization lowered from $::env(CORE_UTILIZATION) to $utilization"
  set ::env(CORE_UTILIZATION) $utilization
}
