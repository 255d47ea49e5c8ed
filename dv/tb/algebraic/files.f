-F ../../../rtl/ekt_lane.f
../../sva/ekt_algebraic_checker.sv
../../sva/ekt_gf_inv_checker.sv
bch_reference.sv
../../tests/cases/alg_line_cases.sv
alg_if.sv
alg_classes.sv
tb_algebraic.sv
