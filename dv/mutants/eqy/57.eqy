# Row 57 on the adaptive coefficient unit with its divider
[gold]
read_slang -I @GOLD@/include @GOLD@/ekt_coef_divide.v @GOLD@/ekt_alpha_adapt.v --top ekt_alpha_adapt
prep -flatten -top ekt_alpha_adapt
memory_map
opt_clean

[gate]
read_slang -I @GATE@/include @GATE@/ekt_coef_divide.v @GATE@/ekt_alpha_adapt.v --top ekt_alpha_adapt
prep -flatten -top ekt_alpha_adapt
memory_map
opt_clean

# The held result is read only in the cycle after a take meets a result, and
# both sides load it in that cycle, so we leave the held registers unmatched.
[match ekt_alpha_adapt]
gold-nomatch held_ctx_reg,held_seq_reg,held_half_reg,held_value_reg
gold-nomatch result_ctx,result_seq,result_half,result_value,result_current

# The held flag and what sets it stay inside the partitions, so that a
# partition sees the cycle that loaded the held registers.
[collect ekt_alpha_adapt]
bind held_valid_reg,result_valid,take

[strategy sat]
use sat
depth 4
noapply ekt_alpha_adapt.coef_reg.0

# The coefficient partitions need the cycle that loaded the held registers,
# which a window of free state does not give, so PDR proves them from their
# initial state.
[strategy pdr]
use sby
engine abc pdr
apply ekt_alpha_adapt.coef_reg.0
