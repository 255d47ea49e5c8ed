[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I include slot_owner_prop.sv ekt_frame_store.v ram_blackbox.sv --top slot_owner_prop
hierarchy -top slot_owner_prop
cutpoint -blackbox
prep -top slot_owner_prop

[files]
slot_owner_prop.sv
ram_blackbox.sv
../../rtl/ekt_frame_store.v
include/ekt_defs.vh ../../rtl/include/ekt_defs.vh
include/ekt_params.vh ../../rtl/include/ekt_params.vh
