../../../rtl/ekt_clock_gate.v
../../../rtl/ekt_ram_1r1w.v
../../models/fakeregfile_128x64.v
../../models/fakeregfile_64x64.v
tb_ram_1r1w.v
