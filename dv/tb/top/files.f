-F ../../../rtl/ekt_top.f
../../models/fakeregfile_128x64.v
../../models/fakeregfile_64x64.v
../../sva/ekt_check_pkg.sv
../../sva/ekt_coef_pkg.sv
../../sva/ekt_coef_checker.sv
../../sva/ekt_alpha_adapt_checker.sv
../../sva/ekt_decision_checker.sv
../../sva/ekt_top_checker.sv
../../sva/ekt_frame_store_checker.sv
../../sva/ekt_engine_checker.sv
../../sva/ekt_skip_path_checker.sv
../../sva/ekt_write_back_checker.sv
../../sva/ekt_emit_feed_checker.sv
../../sva/ekt_lane_checker.sv
../../sva/ekt_algebraic_checker.sv
../../sva/ekt_encoder_checker.sv
../../sva/ekt_gf_inv_checker.sv
../../sva/ekt_corner_checker.sv
../../sva/ekt_lane_halves_checker.sv
../../sva/ekt_band_delay_checker.sv
../../sva/ekt_delay_schedule_checker.sv
../../sva/ekt_two_half_model.sv
../../sva/ekt_ingress_checker.sv
../../sva/ekt_egress_checker.sv
../../sva/ekt_rprime_checker.sv
../../sva/ekt_iteration_control_checker.sv
../../sva/ekt_convergence_checker.sv
../../sva/ekt_select_checker.sv
../../sva/ekt_emit_checker.sv
../../sva/ekt_fifo_checker.sv
tb_top_if.sv
tb_top_frame.sv
tb_top_agents.sv
tb_top_regs.sv
tb_top_scoreboard.sv
tb_top_enc.sv
tb_top_env.sv
tb_top_tests.sv
tb_top_enc_tests.sv
tb_top_enc_rate_tests.sv
tb_top_flight_tests.sv
tb_top_status_tests.sv
tb_top_exit_tests.sv
tb_top_apb_reset_tests.sv
tb_top_soft_tests.sv
tb_top_adapt_tests.sv
tb_top_cube_tests.sv
tb_top_handshakes.sv
tb_top_enc_handshakes.sv
tb_top.sv
