read_liberty $::env(LIBERTY)
read_verilog $::env(NETLIST)
link_design $::env(TOP)
read_sdc syn/unit.sdc

# Worst setup slack per register, named without its bit indices
set groups [dict create]
foreach reg [all_registers -cells] {
  regsub {\\*sg13g2_\w+$} [get_full_name $reg] {} group
  regsub {(\[[0-9]+\])+$} $group {} group
  dict lappend groups $group $reg
}
puts [format "%-32s %6s %8s" "register" "bits" "slack"]
foreach group [lsort [dict keys $groups]] {
  set cells [dict get $groups $group]
  set path [find_timing_paths -to [get_pins -of_objects $cells -filter "name == D"] -path_delay max]
  puts [format "%-32s %6d %8.3f" $group [llength $cells] [get_property $path slack]]
}
set path [find_timing_paths -to [all_outputs] -path_delay max]
puts [format "%-32s %6d %8.3f" "outputs" [llength [all_outputs]] [get_property $path slack]]

report_checks -path_delay max -digits 3
report_worst_slack -max -digits 3
report_worst_slack -min -digits 3
