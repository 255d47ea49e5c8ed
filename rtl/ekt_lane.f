+incdir+include
ekt_gf_mul.v
ekt_gf_inv.v
ekt_gf_log_rom.v
ekt_gf_position_rom.v
ekt_gf_quadratic_rom.v
ekt_gf_cubic_rom.v
ekt_gf_locator_rom.v
ekt_gf5_position_rom.v
ekt_gf5_log_rom.v
ekt_gf4_position_rom.v
ekt_gf4_log_rom.v
ekt_algebraic.v
ekt_word_check.v
ekt_clock_gate.v
ekt_receive.v
ekt_select_score.v
ekt_select_pair.v
ekt_select.v
ekt_emit.v
ekt_lane.v
