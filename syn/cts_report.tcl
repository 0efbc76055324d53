foreach corner $::env(CORNERS) {
  puts "clock tree at corner $corner"
  report_clock_latency -scenes [sta::find_scene $corner]
  report_clock_skew -hold -scenes [sta::find_scene $corner]
}
