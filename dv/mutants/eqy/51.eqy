# Row 51 on egress at NENG = 2, MPAR = 2, where the wider slice only rewrites the zero padding of the read words
[gold]
read_slang -I @GOLD@/include @GOLD@/ekt_egress.v @GOLD@/ekt_egress_chunk.v @GOLD@/ekt_egress_soft.v @GOLD@/ekt_egress_soft_buffer.v @GOLD@/ekt_fifo.v --top ekt_egress -G NENG=2 -G MPAR=2 -G LLR_WIDTH=4
prep -flatten -top ekt_egress
memory_map
opt_clean

[gate]
read_slang -I @GATE@/include @GATE@/ekt_egress.v @GATE@/ekt_egress_chunk.v @GATE@/ekt_egress_soft.v @GATE@/ekt_egress_soft_buffer.v @GATE@/ekt_fifo.v --top ekt_egress -G NENG=2 -G MPAR=2 -G LLR_WIDTH=4
prep -flatten -top ekt_egress
memory_map
opt_clean

[strategy sat]
use sat
depth 3
