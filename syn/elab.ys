# Elaboration check of the whole design
hierarchy -check -top wp_top
proc
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr

# Loops through module ports show only in the flattened design
flatten
opt_clean
check -assert
