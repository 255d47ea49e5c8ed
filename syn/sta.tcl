# Slow-corner timing of the linked ekt_top netlist

foreach lib $::env(EKT_LIBS) {
  read_liberty $lib
}
read_verilog $::env(EKT_NETLIST)
link_design ekt_top
read_sdc $::env(EKT_SDC)

# Leaf cells, linked parts and units
set cells 0
set macros 0
set area 0.0
set unlinked 0
set engines 0
set lanes 0
set units {}
foreach cell [get_cells -hierarchical *] {
  set ref [get_property $cell ref_name]
  if {[get_property $cell is_hierarchical]} {
    set base [lindex [split $ref "\$"] 0]
    switch -- $base {
      ekt_engine { incr engines }
      ekt_lane { incr lanes }
    }
    lappend units $cell
    continue
  }
  if {![info exists cell_area($ref)]} {
    set liberty [get_property $cell liberty_cell]
    if {$liberty eq ""} {
      incr unlinked
      puts "unlinked [get_full_name $cell] $ref"
      continue
    }
    set cell_area($ref) [get_property $liberty area]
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
puts "engines $engines of $::env(EKT_NENG)"
puts "lanes $lanes of [expr {$::env(EKT_NENG) * $::env(EKT_MPAR)}]"
puts "unlinked $unlinked"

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

# Latest arrival at each unit input and earliest required time at each unit
# output, over every instance of the unit and every bit of the port. These
# are what the logic around a unit takes of the cycle in the assembled top.
# A hierarchical pin has no timing of its own, so each is read at the leaf
# pin that drives its net, outside the unit for an input and inside for an
# output. Clock pins are left out.
puts "== port times"
set period [get_property [get_clocks clk] period]
foreach inst $units {
  set base [lindex [split [get_property $inst ref_name] "\$"] 0]
  set prefix [string length [get_full_name $inst]]
  foreach pin [get_pins -of_objects $inst] {
    set port [regsub {\[\d+\]$} [string range [get_full_name $pin] [expr {$prefix + 1}] end] ""]
    if {[string match clk* $port]} {
      continue
    }
    set driver [lindex [sta::net_driver_pins [get_nets -of_objects $pin]] 0]
    if {$driver eq ""} {
      continue
    }
    set direction [get_property $pin direction]
    set key "$base $port"
    foreach edge {rise fall} {
      set arrival [get_property $driver arrival_max_$edge]
      set slack [get_property $driver slack_max_$edge]
      if {![string is double -strict $arrival] || ![string is double -strict $slack]
          || abs($arrival) > 1e6 || abs($slack) > 1e6} {
        continue
      }
      if {$direction eq "input"} {
        set used $arrival
      } else {
        set used [expr {$period - $arrival - $slack}]
      }
      if {![info exists port_used($key)] || $used > $port_used($key)} {
        set port_used($key) $used
        set port_dir($key) $direction
      }
    }
  }
}
foreach key [lsort [array names port_used]] {
  puts [format "port %s %s %.0f" $key $port_dir($key) $port_used($key)]
}

puts "== end"
report_checks -path_delay max -group_path_count 10 -sort_by_slack -fields {fanout cap slew} \
  -digits 0 > $::env(EKT_PATHS)
