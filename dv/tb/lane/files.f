-F ../../../rtl/ekt_lane.f
../../sva/ekt_check_pkg.sv
../../sva/ekt_lane_checker.sv
../../sva/ekt_lane_halves_checker.sv
../../sva/ekt_algebraic_checker.sv
../../sva/ekt_gf_inv_checker.sv
../../sva/ekt_select_checker.sv
../../sva/ekt_emit_checker.sv
../algebraic/bch_reference.sv
lane_cube_dpi.sv
lane_if.sv
lane_classes.sv
tb_lane.sv
