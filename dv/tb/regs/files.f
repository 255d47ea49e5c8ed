-F ../../../rtl/ekt_top.f
../../models/fakeregfile_128x64.v
../../models/fakeregfile_64x64.v
tb_regs_header.sv
