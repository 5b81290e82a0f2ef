set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set die [$block getDieArea]

# MIDDLE OF THE BOTTOM EDGE
set middle [expr {double([$die xMin] + [$die xMax]) / 2 / $dbu}]
place_pin -pin_name clk -layer M5 \
  -location [list $middle [expr {double([$die yMin]) / $dbu}]] -force_to_die_boundary
