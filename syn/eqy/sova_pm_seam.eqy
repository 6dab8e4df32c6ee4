# SOVA path memory seam state equivalence

[gold]
read_slang --no-implicit-memories -I. wp_sova_pm.v --top wp_sova_pm
prep -top wp_sova_pm
opt_clean

[gate]
read_slang --no-implicit-memories -I. wp_sova_pm_mutant.v --top wp_sova_pm_mutant
prep -top wp_sova_pm_mutant
rename wp_sova_pm_mutant wp_sova_pm
opt_clean

# Keep the seam shift register and its count unmatched
# The count must sit in the seam partition with the shift register, because as
# a matched net it would enter that partition as a free input.
[match *]
gold-nomatch seam_shift_reg
gold-nomatch seam_count_reg

# Leave the wires of the path memory cells unmatched as well
# Each register then takes its input logic into one partition, in place of a
# partition for every wire of every cell.
[match *]
gold-nomatch /.*\.(init_bit|shifted_bit|own_bit|rel_new|rel_own|label_a|label_b|rel_survivor|update|difference)/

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
