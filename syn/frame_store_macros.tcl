# Frame store macro placement: the slots' register file macros in a grid of
# back-to-back pairs, run by the flow's macro placement step
#
# Each fakeregfile_128x64 has all its signal pins on one 33.6 um edge on M4,
# and a fakeregfile_64x64 on one 28 um edge. Macro column c holds the 64-bit
# column c of every slot's word, and macro row Rs+r holds slot s, macro row
# r, for the R macro rows of a slot (two at MPAR = 8, one at MPAR = 16). The
# macros of a column share their write data and feed the same read
# multiplexers. Even columns keep the pin edge on the left (R0) and
# odd columns are mirrored (MY), so the two columns of a pair sit back to
# back and every vertical channel between pairs faces the pins of two
# columns. The channels hold the column's multiplexers and read registers.
# The pairs are spread evenly across the core, leaving a channel at each
# side, and the rows are stacked in the middle of the core with a small gap.
# The core area set in config.mk fixes the channel width.

set pair_gap 0.432
set row_gap 3.12
set snap 2.16

set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
set core_lx [expr {double([$core xMin]) / $dbu}]
set core_ly [expr {double([$core yMin]) / $dbu}]
set core_w [expr {double([$core dx]) / $dbu}]
set core_h [expr {double([$core dy]) / $dbu}]

set cols 0
set slot_rows 0
set found {}
foreach inst [$block getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }
  set name [$inst getName]
  if { ![regexp {g_slot\\?\[(\d+)\\?\].*g_row\\?\[(\d+)\\?\].*g_col\\?\[(\d+)\\?\]} $name -> slot row col] } {
    error "frame store macro $name has no slot, row and column in its name"
  }
  lappend found [list $name $slot $row $col $inst]
  set cols [expr {max($cols, $col + 1)}]
  set slot_rows [expr {max($slot_rows, $row + 1)}]
}

# Macro rows of one slot: two of fakeregfile_128x64 at MPAR = 8, one of
# fakeregfile_64x64 at MPAR = 16
set rows 0
set macros {}
foreach macro $found {
  lassign $macro name slot row col inst
  set grid_row [expr {$slot_rows * $slot + $row}]
  lappend macros [list $name $grid_row $col $inst]
  set rows [expr {max($rows, $grid_row + 1)}]
}
if { [llength $macros] != $rows * $cols || $cols % 2 != 0 } {
  error "frame store macros do not form a grid of pairs: [llength $macros] macros, $rows rows, $cols columns"
}

set master [[lindex $macros 0 3] getMaster]
set macro_w [expr {double([$master getWidth]) / $dbu}]
set macro_h [expr {double([$master getHeight]) / $dbu}]
set pairs [expr {$cols / 2}]
set pair_w [expr {2 * $macro_w + $pair_gap}]
set channel [expr {($core_w - $pairs * $pair_w) / ($pairs + 1)}]
set stack_h [expr {$rows * $macro_h + ($rows - 1) * $row_gap}]
if { $channel < 4.0 || $stack_h > $core_h } {
  error "frame store core of $core_w by $core_h um is too small for $rows rows of $pairs pairs"
}
set row_pitch [expr {$macro_h + $row_gap}]
set bottom [expr {$core_ly + $snap * floor(($core_h - $stack_h) / 2 / $snap)}]
puts "frame store macros: $rows rows of $pairs pairs, channels of [format %.2f $channel] um"

foreach macro $macros {
  lassign $macro name grid_row col inst
  set pair [expr {$col / 2}]
  set x [expr {$core_lx + $channel + $pair * ($pair_w + $channel)}]
  if { $col % 2 } {
    set x [expr {$x + $macro_w + $pair_gap}]
    set orient MY
  } else {
    set orient R0
  }
  set y [expr {$bottom + $grid_row * $row_pitch}]
  place_macro -macro_name $name -location [list $x $y] -orientation $orient
}
puts "frame store macros: placed [llength $macros]"
