# Timing loop acquisition length equivalence

[gold]
read_slang --no-implicit-memories -I. wp_quiet.v wp_timing_loop.v --top wp_timing_loop
prep -top wp_timing_loop
flatten
opt_clean

[gate]
read_slang --no-implicit-memories -I. wp_quiet.v wp_timing_loop_mutant.v --top wp_timing_loop_mutant
prep -top wp_timing_loop_mutant
rename wp_timing_loop_mutant wp_timing_loop
flatten
opt_clean

# Keep the gate edge, the gain pipeline and the valid chain unmatched
# The reset value of the acquisition length reaches the gains, and only the gate
# edge and the valid chain keep those gains from the filter. Every net on that
# path must sit inside the filter partitions, because a matched net would enter
# them as a free input.
[match *]
gold-nomatch gate_prev_reg
gold-nomatch rise
gold-nomatch fall
gold-nomatch restart
gold-nomatch beat
gold-nomatch active
gold-nomatch active_reg
gold-nomatch acq_len_reg
gold-nomatch acq_len
gold-nomatch acquire
gold-nomatch kp_gear
gold-nomatch ki_gear
gold-nomatch kp_stage_reg*
gold-nomatch ki_stage_reg*
gold-nomatch kp_reg
gold-nomatch ki_reg
gold-nomatch prop_wide
gold-nomatch int_wide
gold-nomatch round_index
gold-nomatch int_round
gold-nomatch prop_step
gold-nomatch freq_sum

# Prove each net as one partition
[collect *]
join *

# Try induction first, then property-directed reachability
[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
