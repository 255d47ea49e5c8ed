-F ../../../rtl/ekt_lane.f
../../sva/ekt_select_checker.sv
select_classes.sv
tb_select.sv
