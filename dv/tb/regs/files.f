-F ../../../rtl/ekt_top.f
tb_regs_header.sv
