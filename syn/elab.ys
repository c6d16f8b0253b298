# Elaborate the whole design and fail on latches, loops and net faults
read_slang -f rtl/bft.f --top bft_top
hierarchy -check -top bft_top
proc
opt_clean
flatten
select -assert-none t:$dlatch t:$adlatch t:$sr t:$dlatchsr
check -assert -noinit
