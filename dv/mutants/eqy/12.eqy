# Row 12 touches only the engine's own emit pipe, so the lanes and the
# other engine units are black boxes and the engine is taken at MPAR = 2.
[gold]
read_slang -I @GOLD@/include -F @GOLD@/ekt_engine.f --top ekt_engine -GMPAR=2 --blackboxed-module ekt_lane --blackboxed-module ekt_iteration_control --blackboxed-module ekt_ram_1r1w --blackboxed-module ekt_sequencer --blackboxed-module ekt_skip_path --blackboxed-module ekt_band_delay
prep -top ekt_engine
memory_map
opt_clean

[gate]
read_slang -I @GATE@/include -F @GATE@/ekt_engine.f --top ekt_engine -GMPAR=2 --blackboxed-module ekt_lane --blackboxed-module ekt_iteration_control --blackboxed-module ekt_ram_1r1w --blackboxed-module ekt_sequencer --blackboxed-module ekt_skip_path --blackboxed-module ekt_band_delay
prep -top ekt_engine
memory_map
opt_clean

[strategy sat]
use sat
depth 3
