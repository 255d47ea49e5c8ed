../../../rtl/ekt_gf_position_rom.v
../../../rtl/ekt_gf5_position_rom.v
../../../rtl/ekt_gf4_position_rom.v
../../../rtl/ekt_word_check.v
../algebraic/bch_reference.sv
word_check_if.sv
word_check_classes.sv
tb_word_check.sv
