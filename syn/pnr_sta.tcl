# Routing and two-corner timing of one routed unit from the flow's final database

set results $::env(EKT_RESULTS)
set corners {WC BC}

define_corners {*}$corners
foreach lib $::env(EKT_WC_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(EKT_BC_LIBS) {
  read_liberty -corner BC $lib
}
read_db $results/6_final.odb
read_sdc $results/6_1_fill.sdc
read_spef $results/6_final.spef
set_propagated_clock [all_clocks]

# Logic cells only, leaving out taps, fillers and decaps
set block [ord::get_db_block]
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master isCore] && ![regexp {^(TAPCELL|FILLER|DECAP)} [$master getName]]} {
    incr cells
  }
}
puts "== cells"
puts "cells $cells"
puts "macros $macros"
puts "registers [llength [all_registers -edge_triggered]]"

puts "== area"
report_design_area

# A net with two or more pins and no wire is unrouted
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  set wire [$net getWire]
  if {$wire eq "" || $wire eq "NULL"} {
    incr unrouted
  }
}
puts "== routing"
puts "nets $nets"
puts "unrouted $unrouted"

foreach corner $corners {
  puts "== timing $corner"
  puts [format "setup worst %.1f" [sta::worst_slack -max -corner $corner]]
  puts [format "setup tns %.1f" [sta::total_negative_slack -max -corner $corner]]
  puts [format "hold worst %.1f" [sta::worst_slack -min -corner $corner]]
  puts [format "hold tns %.1f" [sta::total_negative_slack -min -corner $corner]]
}

puts "== end"

# Five worst paths of each check and corner, for a closer look
set paths $::env(EKT_PATHS)
close [open $paths w]
foreach corner $corners {
  foreach delay {max min} {
    report_checks -path_delay $delay -corner $corner -group_path_count 5 \
      -fields {fanout cap slew} -digits 0 >> $paths
  }
}
