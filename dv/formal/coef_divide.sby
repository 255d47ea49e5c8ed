# k-induction at depth 20, longer than the divider's ten-cycle run
[options]
mode prove
depth 20

[engines]
smtbmc yices

[script]
read_slang -I include coef_divide_prop.sv ekt_coef_divide.v --top coef_divide_prop
prep -top coef_divide_prop

[files]
coef_divide_prop.sv
../../rtl/ekt_coef_divide.v
include/ekt_defs.vh ../../rtl/include/ekt_defs.vh
