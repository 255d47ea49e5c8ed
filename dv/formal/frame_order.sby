[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -I include frame_order_prop.sv ekt_frame_store.v ekt_fifo.v ekt_egress.v ekt_egress_chunk.v ekt_egress_soft.v ekt_egress_soft_buffer.v ram_blackbox.sv --top frame_order_prop
hierarchy -top frame_order_prop
cutpoint -blackbox
# The soft unit only carries data, so its beat output is cut and its byte
# flops drop out of the model.
cutpoint w:u_egress.g_narrow.u_chunk.u_soft.beat
prep -top frame_order_prop
memory_map

[files]
frame_order_prop.sv
ram_blackbox.sv
../../rtl/ekt_frame_store.v
../../rtl/ekt_fifo.v
../../rtl/ekt_egress.v
../../rtl/ekt_egress_chunk.v
../../rtl/ekt_egress_soft.v
../../rtl/ekt_egress_soft_buffer.v
include/ekt_defs.vh ../../rtl/include/ekt_defs.vh
include/ekt_params.vh ../../rtl/include/ekt_params.vh
