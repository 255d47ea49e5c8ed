# Routing and timing at one corner of one routed unit from the flow's final database

# One corner a run: with both corners loaded, OpenSTA finds no SS match for
# some FF arcs (XOR, XNOR, half adder) and warns, so we keep them apart.
set results $::env(EKT_RESULTS)
set corner $::env(EKT_CORNER)

foreach lib $::env(EKT_LIBS) {
  read_liberty $lib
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

puts "== timing $corner"
puts [format "setup worst %.1f" [sta::worst_slack -max]]
puts [format "setup tns %.1f" [sta::total_negative_slack -max]]
puts [format "hold worst %.1f" [sta::worst_slack -min]]
puts [format "hold tns %.1f" [sta::total_negative_slack -min]]

puts "== end"

# Five worst paths of each check, for a closer look
report_checks -path_delay max -group_path_count 5 -fields {fanout cap slew} -digits 0 \
  > $::env(EKT_PATHS)
report_checks -path_delay min -group_path_count 5 -fields {fanout cap slew} -digits 0 \
  >> $::env(EKT_PATHS)
