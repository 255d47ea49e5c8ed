# Row 61 on the adaptive coefficient unit, by k-induction from reset
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -I include ekt_coef_divide.v ekt_alpha_adapt.v ekt_alpha_adapt_miter.sv --top alpha_adapt_miter
prep -top alpha_adapt_miter

[files]
ekt_alpha_adapt_miter.sv @GOLD@/../dv/mutants/sby/ekt_alpha_adapt_miter.sv
ekt_coef_divide.v @GOLD@/ekt_coef_divide.v
ekt_alpha_adapt.v @GOLD@/ekt_alpha_adapt.v
gate/ekt_coef_divide.v @GATE@/ekt_coef_divide.v
gate/ekt_alpha_adapt.v @GATE@/ekt_alpha_adapt.v
include/ekt_defs.vh @GOLD@/include/ekt_defs.vh
include/ekt_params.vh @GOLD@/include/ekt_params.vh
