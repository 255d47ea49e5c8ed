# Row 61 on the adaptive coefficient unit, by k-induction from reset
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -I include ekt_coef_divide.v ekt_alpha_adapt.v ekt_alpha_adapt_miter.sv --top ekt_alpha_adapt_miter
prep -top ekt_alpha_adapt_miter

[files]
ekt_alpha_adapt_miter.sv @WORK@/ekt_alpha_adapt_miter.sv
ekt_alpha_adapt_rules.svh @GOLD@/../dv/mutants/sby/ekt_alpha_adapt_rules.svh
ekt_coef_divide.v @GOLD@/ekt_coef_divide.v
ekt_alpha_adapt.v @GOLD@/ekt_alpha_adapt.v
gate/ekt_coef_divide.v @GATE@/ekt_coef_divide.v
gate/ekt_alpha_adapt.v @GATE@/ekt_alpha_adapt.v
include/ekt_defs.vh @GOLD@/include/ekt_defs.vh
include/ekt_params.vh @GOLD@/include/ekt_params.vh

[miter]
# scripts/mutants.py writes the miter from the unit's own ports and
# registers before the proof, and hands sby the script without this
# section. The active flags are left out of the equal registers, and
# the rules file relates them instead.
unit ekt_alpha_adapt
parameter MPAR 8
parameter LLR_WIDTH 5
rules ekt_alpha_adapt_rules.svh
unmatched ctx_active_reg
