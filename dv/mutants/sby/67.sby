# Row 67 on iteration control, by k-induction from reset
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

# The position tables stay logic, because a table turned into a memory
# would be free state in the induction step.
[script]
read_slang -I include ekt_gf_position_rom.v ekt_gf5_position_rom.v ekt_gf4_position_rom.v ekt_word_check.v ekt_iteration_control.v ekt_iteration_control_miter.sv --top ekt_iteration_control_miter --no-proc
hierarchy -top ekt_iteration_control_miter
proc -norom
prep -top ekt_iteration_control_miter

[files]
ekt_iteration_control_miter.sv @WORK@/ekt_iteration_control_miter.sv
ekt_iteration_control_rules.svh @GOLD@/../dv/mutants/sby/ekt_iteration_control_rules.svh
ekt_gf_position_rom.v @GOLD@/ekt_gf_position_rom.v
ekt_gf5_position_rom.v @GOLD@/ekt_gf5_position_rom.v
ekt_gf4_position_rom.v @GOLD@/ekt_gf4_position_rom.v
ekt_word_check.v @GOLD@/ekt_word_check.v
ekt_iteration_control.v @GOLD@/ekt_iteration_control.v
gate/ekt_gf_position_rom.v @GATE@/ekt_gf_position_rom.v
gate/ekt_gf5_position_rom.v @GATE@/ekt_gf5_position_rom.v
gate/ekt_gf4_position_rom.v @GATE@/ekt_gf4_position_rom.v
gate/ekt_word_check.v @GATE@/ekt_word_check.v
gate/ekt_iteration_control.v @GATE@/ekt_iteration_control.v
include/ekt_defs.vh @GOLD@/include/ekt_defs.vh
include/ekt_params.vh @GOLD@/include/ekt_params.vh

[miter]
# scripts/mutants.py writes the miter from the unit's own ports and
# registers before the proof, and hands sby the script without this
# section. The pass number and its port are left out, and the rules
# file checks them from the first load on.
unit ekt_iteration_control
parameter MPAR 8
parameter LLR_WIDTH 5
rules ekt_iteration_control_rules.svh
unmatched dec_half_reg dec_half
