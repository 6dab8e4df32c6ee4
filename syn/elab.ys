# Elaboration check of the whole design, hierarchy kept
hierarchy -check -top wp_top
proc
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
