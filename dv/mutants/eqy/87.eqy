# Row 87 on the three users of the stage follower, side by side at MPAR = 2
[gold]
read_slang -I @GOLD@/include -F @GOLD@/ekt_engine.f @GOLD@/../dv/mutants/eqy/ekt_follower_users.v --top ekt_follower_users
prep -flatten -top ekt_follower_users
memory_map
opt_clean

[gate]
read_slang -I @GATE@/include -F @GATE@/ekt_engine.f @GATE@/../dv/mutants/eqy/ekt_follower_users.v --top ekt_follower_users
prep -flatten -top ekt_follower_users
memory_map
opt_clean

# The word counters differ from reset to the first hit, so we leave them
# and the logic that only they drive unmatched.
[match ekt_follower_users]
gold-nomatch *.word_reg,*follower.word,u_emit_feed.emit_word,u_receive_feed.rcv_word,u_write_back.merge_word
gold-nomatch u_write_back.g_merge_short*position,u_write_back.merge_short_mask,u_write_back.u_skip_path.short_mask
gold-nomatch u_write_back.u_skip_path.g_lane*zero,u_write_back.u_skip_path.g_lane*lane_d,u_write_back.u_skip_path.changed_word
gold-nomatch u_write_back.u_skip_path.skip_v,u_write_back.u_skip_path.skip_d,u_write_back.u_skip_path.skip_changed
gold-nomatch u_write_back.skip_v,u_write_back.skip_d,u_write_back.skip_changed
gold-nomatch u_write_back.merge_slot,u_write_back.merge_addr,u_write_back.u_band_addr.*
gold-nomatch u_write_back.line_v,u_write_back.line_d,u_write_back.g_tile_row*,u_write_back.merge_data

# The counters agree only while a band is active, so we never cut the band
# strobes into partition inputs and a partition keeps the logic behind them.
[collect ekt_follower_users]
bind *active*,*.pop,*.rd_en,*.word_valid,*pipe_valid
bind u_write_back.*first,u_write_back.*last,u_write_back.merge_final,merge_first,merge_final

# We name the partitions that hold the counters, so that the strategies
# below can pick them out.
[partition ekt_follower_users]
name emit_band u_emit_feed.u_follower.active_reg
name receive_band u_receive_feed.u_follower.active_reg
name merge_band u_write_back.u_merge_follower.active_reg

# The feeds never read their counter, so only a whole band walk relates the
# two, too deep for k-induction. PDR proves the band partitions from their
# initial state and sat proves the rest.
[strategy sat]
use sat
depth 5
noapply ekt_follower_users.emit_band
noapply ekt_follower_users.receive_band
noapply ekt_follower_users.merge_band

[strategy pdr]
use sby
engine abc pdr
apply ekt_follower_users.emit_band
apply ekt_follower_users.receive_band
apply ekt_follower_users.merge_band
