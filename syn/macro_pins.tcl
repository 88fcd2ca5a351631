# MACRO PIN ACCESS
# The register-file and RAM views place every M4 pin 24 nm from the end of the
# macro's own M4 power strap. A via from M5 onto such a pin carries an M4
# enclosure that reaches past the pin towards the strap and breaks its
# end-of-line spacing. M5 is therefore blocked over each column of macro pins,
# so the pins are reached on M4 from outside the macro and the first via sits
# clear of the pin.
set block [ord::get_db_block]
set via_layer [[ord::get_db_tech] findLayer M5]
set margin_x [ord::microns_to_dbu 0.036]
set margin_y [ord::microns_to_dbu 0.048]
set blocked 0

foreach inst [$block getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }

  # Pin columns by their x extent
  set columns [dict create]
  foreach iterm [$inst getITerms] {
    if { [$iterm getSigType] in {POWER GROUND} } {
      continue
    }
    set box [$iterm getBBox]
    set key [list [$box xMin] [$box xMax]]
    if { [dict exists $columns $key] } {
      lassign [dict get $columns $key] low high
      dict set columns $key [list [expr { min($low, [$box yMin]) }] [expr { max($high, [$box yMax]) }]]
    } else {
      dict set columns $key [list [$box yMin] [$box yMax]]
    }
  }

  dict for {key span} $columns {
    lassign $key x_min x_max
    lassign $span y_min y_max
    odb::dbObstruction_create $block $via_layer \
      [expr { $x_min - $margin_x }] [expr { $y_min - $margin_y }] \
      [expr { $x_max + $margin_x }] [expr { $y_max + $margin_y }]
    incr blocked
  }
}

puts "Blocked M5 over $blocked macro pin columns"
