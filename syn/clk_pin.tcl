# CLOCK PIN
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set die [$block getDieArea]
set x [expr {[$die xMin] / double($dbu)}]
set y [expr {([$die yMin] + [$die yMax]) / 2.0 / $dbu}]
place_pin -pin_name clk -layer $::env(IO_PLACER_H) -location [list $x $y] -pin_size {0.8 0.2} -force_to_die_boundary

# No other pin within 10 um, because pins one track from the clock pin broke Metal2 spacing
append ::env(PLACE_PINS_ARGS) [format " -exclude left:%.2f-%.2f" [expr {$y - 10.0}] [expr {$y + 10.0}]]
