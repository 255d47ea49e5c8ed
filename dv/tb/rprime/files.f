../../../rtl/ekt_rprime_word.v
../../../rtl/ekt_rprime_stage.v
tb_rprime_stage.v
