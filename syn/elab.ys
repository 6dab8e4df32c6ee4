# Elaboration check of the whole design
read_slang -Irtl -f rtl/wp_top.f --top wp_top
hierarchy -check -top wp_top
proc
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
