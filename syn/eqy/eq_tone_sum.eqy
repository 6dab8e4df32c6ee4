# Equalizer tone sum equivalence

[gold]
read_slang --no-implicit-memories -I. wp_quiet.v wp_eq_const.v wp_eq_fdts.v wp_eq.v --top wp_eq
prep -top wp_eq
flatten
opt_clean

[gate]
read_slang --no-implicit-memories -I. wp_quiet.v wp_eq_const.v wp_eq_fdts.v wp_eq_mutant.v --top wp_eq_mutant
prep -top wp_eq_mutant
rename wp_eq_mutant wp_eq
flatten
opt_clean

# Prove each net as one partition
[collect *]
join *

[strategy sat]
use sat
depth 5
