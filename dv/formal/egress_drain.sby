[options]
mode prove
depth 24

[engines]
smtbmc yices

[script]
read_slang -I include egress_drain_prop.sv ekt_fifo.v ekt_egress.v --top egress_drain_prop
prep -top egress_drain_prop
memory_map

[files]
egress_drain_prop.sv
../../rtl/ekt_fifo.v
../../rtl/ekt_egress.v
include/ekt_defs.vh ../../rtl/include/ekt_defs.vh
include/ekt_params.vh ../../rtl/include/ekt_params.vh
