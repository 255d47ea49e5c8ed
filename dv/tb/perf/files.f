-F ../../../rtl/ekt_top.f
../../sva/ekt_check_pkg.sv
../../sva/ekt_coef_pkg.sv
../../sva/ekt_coef_checker.sv
../../sva/ekt_alpha_adapt_checker.sv
../../sva/ekt_decision_checker.sv
../../sva/ekt_frame_store_checker.sv
../../sva/ekt_engine_checker.sv
../../sva/ekt_skip_path_checker.sv
../../sva/ekt_write_back_checker.sv
../../sva/ekt_emit_feed_checker.sv
../../sva/ekt_algebraic_checker.sv
../../sva/ekt_gf_inv_checker.sv
../../sva/ekt_lane_checker.sv
../../sva/ekt_top_checker.sv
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
../top/tb_top_if.sv
perf_probe.sv
perf_frame.sv
perf_agents.sv
perf_scoreboard.sv
perf_counters.sv
tb_perf.sv
