# ekt_top and unit constraints, one 450 MHz clock, times in ps

set clk_period 2222
create_clock -name clk -period $clk_period [get_ports clk]

# The lane stages laid out on their own take their gate's output as the port
# clk_gated. It is clk delayed by the gate, so it gets a clock of the same
# period and edges, and paths between the two are timed as one clock.
set clk_gated [get_ports -quiet clk_gated]
if {[llength $clk_gated]} {
  create_clock -name clk_gated -period $clk_period $clk_gated
}
set_clock_uncertainty 50 [all_clocks]

# We assume the neighbouring blocks launch and capture on registers close to
# the ports, leaving 40% of the cycle outside for the maximum and 5% for the
# minimum, so each port keeps 60% of the cycle for its own logic.
set in_max [expr {0.40 * $clk_period}]
set in_min [expr {0.05 * $clk_period}]
set out_max [expr {0.40 * $clk_period}]
set out_min [expr {0.05 * $clk_period}]

# A unit laid out on its own with no register of its own (ekt_lane_steer)
# sits between two registers of its parent, so its inputs come straight from
# a register and its outputs go straight into one. Both sides then keep 10%
# of the cycle, because the 40% budgets would leave an input-to-output path
# only 20% of the cycle when the parent gives it the whole cycle.
if {[llength [all_registers]] == 0} {
  set in_max [expr {0.10 * $clk_period}]
  set out_max [expr {0.10 * $clk_period}]
}

# Inside ekt_top every port of a unit faces another unit on the same clock
# tree. With propagated clocks we take the port delays from the clock's
# arrival at one of the unit's own registers, not from the clock source,
# because from the source every input would have to be held past the whole
# tree latency, which the other unit's registers also see in the top.
# With ideal clocks, as in synthesis, the reference adds nothing.
#
# The lane stages clock most of their registers from clk_gated, and in the
# lane their ports face the gated registers of the neighbouring stages, so
# we take the reference from the clock with more registers.
set reference_clock [get_clocks clk]
if {[llength $clk_gated] && [llength [all_registers -clock [get_clocks clk_gated]]]
    > [llength [all_registers -clock [get_clocks clk]]]} {
  set reference_clock [get_clocks clk_gated]
}
set reference [lindex [all_registers -clock $reference_clock -edge_triggered -clock_pins] 0]
set reference_args {}
if {$reference ne ""} {
  set reference_args [list -reference_pin $reference]
}

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $in_max -clock $reference_clock {*}$reference_args $data_inputs
set_input_delay -min $in_min -clock $reference_clock {*}$reference_args $data_inputs
set_output_delay -max $out_max -clock $reference_clock {*}$reference_args [all_outputs]
set_output_delay -min $out_min -clock $reference_clock {*}$reference_args [all_outputs]

# Smaller budgets taken from the assembled top. Each figure is the latest
# arrival at the listed inputs, or the most of the cycle that the logic after
# the listed outputs takes, over every instance and bit in the full-size
# make synth run. The register block's engine_busy figure is not from that
# run. The sequencer drives it with no logic between, so it is the arrival
# at the sequencer's busy port with the sequencer synthesized on its own
# (syn/unit_timing.sh ekt_sequencer MPAR=8).
# The port gets that figure plus 10% of the cycle for wiring instead of 40%.
# Only ports whose unit misses its layout with 40% are listed.
#   unit  ports  direction  time used outside (ps)  reason
set derived_budgets {
  ekt_sequencer {slot_desc slot_state} input 114
    "straight from the frame store's descriptor and state registers"
  ekt_sequencer {eng_take eng_take_slot} output 418
    "into the frame store's slot state update, a few gates deep"
  ekt_iteration_control {check_beta} input 109
    "straight from the engine's band context register"
  ekt_iteration_control {skip_mag} output 139
    "straight into the engine's band ring"
  ekt_csr {engine_busy} input 170
    "one OR of the sequencer's context and done flags, into PRDATA"
}
set design [expr {[info exists ::env(DESIGN_NAME)] ? $::env(DESIGN_NAME) : "ekt_top"}]
foreach {unit ports direction used reason} $derived_budgets {
  if {$unit ne $design} {
    continue
  }
  set budget [expr {$used + 0.10 * $clk_period}]
  if {$direction eq "input"} {
    set_input_delay -max $budget -clock $reference_clock {*}$reference_args [get_ports $ports]
  } else {
    set_output_delay -max $budget -clock $reference_clock {*}$reference_args [get_ports $ports]
  }
}

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.9 [all_outputs]

# test_en is a static scan-mode pin and never toggles in functional mode.
# Units laid out on their own may have neither test_en nor rst_n.
set test_en [get_ports -quiet test_en]
if {[llength $test_en]} {
  set_false_path -from $test_en
}

# Before placement rst_n drives thousands of flops through no buffer tree,
# so its pins are left untimed unless EKT_TIME_RESET is set. make pnr sets
# it, because the layout flow buffers the reset net before it is timed.
set rst_n [get_ports -quiet rst_n]
if {[llength $rst_n] && (![info exists ::env(EKT_TIME_RESET)] || !$::env(EKT_TIME_RESET))} {
  set_false_path -from $rst_n
}
