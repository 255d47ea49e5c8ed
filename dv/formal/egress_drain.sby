[options]
mode prove
depth 24

[engines]
smtbmc yices

[script]
read_slang -I include egress_drain_prop.sv ekt_fifo.v ekt_egress.v ekt_egress_soft.v --top egress_drain_prop
# The soft unit only carries data, so its beat output is cut and its byte
# flops drop out of the model.
cutpoint w:u_egress.u_soft.beat
prep -top egress_drain_prop
memory_map

[files]
egress_drain_prop.sv
../../rtl/ekt_fifo.v
../../rtl/ekt_egress.v
../../rtl/ekt_egress_soft.v
include/ekt_defs.vh ../../rtl/include/ekt_defs.vh
include/ekt_params.vh ../../rtl/include/ekt_params.vh
