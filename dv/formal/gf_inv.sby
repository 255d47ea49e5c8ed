[options]
mode prove

[engines]
smtbmc yices

[script]
read_slang -I include gf_inv_prop.sv ekt_gf_inv.v ekt_gf_mul.v --top gf_inv_prop
prep -top gf_inv_prop

[files]
gf_inv_prop.sv
../../rtl/ekt_gf_inv.v
../../rtl/ekt_gf_mul.v
include/ekt_defs.vh ../../rtl/include/ekt_defs.vh
