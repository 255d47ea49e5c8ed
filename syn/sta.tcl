# Slow-corner timing of the synthesized ekt_top netlist

foreach lib $::env(EKT_LIBS) {
  read_liberty $lib
}
read_verilog $::env(EKT_NETLIST)
link_design ekt_top
read_sdc $::env(EKT_SDC)

# Leaf cells only, since the netlist keeps the larger modules
set cells 0
set macros 0
set area 0.0
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical]} {
    continue
  }
  set ref [get_property $cell ref_name]
  if {![info exists cell_area($ref)]} {
    set cell_area($ref) [get_property [get_property $cell liberty_cell] area]
  }
  incr cells
  if {[string match fakeregfile* $ref]} {
    incr macros
  }
  set area [expr {$area + $cell_area($ref)}]
}

puts "== cells"
puts "cells $cells"
puts "macros $macros"
puts "registers [llength [all_registers -edge_triggered]]"

puts "== area"
puts [format "area %.1f um^2" $area]

puts "== setup"
report_worst_slack -max -digits 0
report_tns -max -digits 0

puts "== hold"
report_worst_slack -min -digits 0

puts "== worst paths"
report_checks -path_delay max -group_path_count 10 -sort_by_slack -format summary -digits 0

# Every endpoint once, binned by unit in the report
puts "== endpoints"
report_checks -path_delay max -group_path_count 1000000 -endpoint_path_count 1 -format end \
  -sort_by_slack -digits 0

puts "== end"
report_checks -path_delay max -group_path_count 10 -sort_by_slack -fields {fanout cap slew} \
  -digits 0 > $::env(EKT_PATHS)
