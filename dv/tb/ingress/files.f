../../../rtl/ekt_gearbox.v
../../../rtl/ekt_wide_gearbox.v
../../../rtl/ekt_band_buffer.v
../../../rtl/ekt_ingress.v
../../sva/ekt_two_half_model.sv
../../sva/ekt_ingress_checker.sv
tb_ingress.sv
