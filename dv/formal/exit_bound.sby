[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I include exit_bound_prop.sv ekt_frame_store.v ekt_sequencer.v ekt_band_addr.v ekt_iteration_control.v ekt_word_check.v ekt_gf_position_rom.v ekt_gf5_position_rom.v ekt_gf4_position_rom.v ram_blackbox.sv --top exit_bound_prop
hierarchy -top exit_bound_prop
cutpoint -blackbox
prep -top exit_bound_prop

[files]
exit_bound_prop.sv
ram_blackbox.sv
../../rtl/ekt_frame_store.v
../../rtl/ekt_sequencer.v
../../rtl/ekt_band_addr.v
../../rtl/ekt_iteration_control.v
../../rtl/ekt_word_check.v
../../rtl/ekt_gf_position_rom.v
../../rtl/ekt_gf5_position_rom.v
../../rtl/ekt_gf4_position_rom.v
include/ekt_defs.vh ../../rtl/include/ekt_defs.vh
include/ekt_params.vh ../../rtl/include/ekt_params.vh
