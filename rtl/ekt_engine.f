+incdir+include
-F ekt_lane.f
ekt_ram_1r1w.v
ekt_band_delay.v
ekt_sequencer.v
ekt_skip_path.v
ekt_iteration_control.v
ekt_frame_store.v
ekt_engine.v
