+incdir+include
-F ekt_lane.f
ekt_ram_1r1w.v
ekt_band_delay.v
ekt_band_addr.v
ekt_sequencer.v
ekt_stage_follower.v
ekt_rprime_word.v
ekt_rprime_stage.v
ekt_skip_path.v
ekt_iteration_control.v
ekt_coef_divide.v
ekt_alpha_adapt.v
ekt_lane_steer.v
ekt_receive_feed.v
ekt_emit_feed.v
ekt_write_back.v
ekt_frame_store.v
ekt_engine.v
