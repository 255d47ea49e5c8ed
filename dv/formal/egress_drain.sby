[tasks]
m2 default
m4

[options]
mode prove
m2: depth 24
# A square band at m = 4 is pinned only in its last 8 of 32 words, and the
# induction does not close at depth 24.
m4: depth 32

[engines]
smtbmc yices

[script]
m2: read_slang -I include egress_drain_prop.sv ekt_fifo.v ekt_egress.v ekt_egress_chunk.v ekt_egress_soft.v ekt_egress_soft_buffer.v --top egress_drain_prop
m4: read_slang -I include egress_drain_prop.sv ekt_fifo.v ekt_egress.v ekt_egress_chunk.v ekt_egress_soft.v ekt_egress_soft_buffer.v -G MPAR=4 --top egress_drain_prop
# The soft unit only carries data, so its beat output is cut and its byte
# flops drop out of the model.
cutpoint w:u_egress.g_narrow.u_chunk.u_soft.beat
prep -top egress_drain_prop
memory_map

[files]
egress_drain_prop.sv
../../rtl/ekt_fifo.v
../../rtl/ekt_egress.v
../../rtl/ekt_egress_chunk.v
../../rtl/ekt_egress_soft.v
../../rtl/ekt_egress_soft_buffer.v
include/ekt_defs.vh ../../rtl/include/ekt_defs.vh
include/ekt_params.vh ../../rtl/include/ekt_params.vh
