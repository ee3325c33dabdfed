# Whole-design elaboration check: latches, loops, undriven and multiply driven nets
read_slang -Irtl/include -f rtl/vh_home.f --top vh_home
hierarchy -check -top vh_home
proc
flatten
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert
