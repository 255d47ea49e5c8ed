../../../rtl/ekt_fifo.v
../../../rtl/ekt_egress_soft_buffer.v
../../../rtl/ekt_egress_soft.v
../../../rtl/ekt_egress_chunk.v
../../../rtl/ekt_egress_wide.v
../../../rtl/ekt_egress_wide_soft.v
../../../rtl/ekt_egress.v
../../sva/ekt_two_half_model.sv
../../sva/ekt_egress_checker.sv
../../sva/ekt_fifo_checker.sv
tb_egress.sv
