# Row m82 against the RTL at the barrier root's ports
[gold]
read_slang -f gold.f --top chw_barrier_root
prep -flatten -top chw_barrier_root
opt_clean

[gate]
read_slang -f gate.f --top chw_barrier_root
prep -flatten -top chw_barrier_root
opt_clean

# The round end set in reset reaches only the previous-round flag, which a run start clears before
# a step can close, so both stay unmatched beside the running flag that shows it
[match chw_barrier_root]
gold-nomatch round_end_q
gold-nomatch previous_good_q
gold-nomatch running_q
gate-nomatch round_end_q
gate-nomatch previous_good_q
gate-nomatch running_q

[strategy pdr]
use sby
depth 4
engine abc pdr
