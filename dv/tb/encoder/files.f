../../../rtl/ekt_fifo.v
../../../rtl/ekt_enc_columns.v
../../../rtl/ekt_enc_output.v
../../../rtl/ekt_enc_output_wide.v
../../../rtl/ekt_enc_widen.v
../../../rtl/ekt_enc_planes.v
../../../rtl/ekt_enc_packer.v
../../../rtl/ekt_enc_cube.v
../../../rtl/ekt_encoder.v
../../sva/ekt_encoder_checker.sv
../../sva/ekt_fifo_checker.sv
enc_if.sv
enc_classes.sv
tb_encoder.sv
