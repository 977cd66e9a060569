# Whole-design elaboration check: no latch, loop, undriven or multiply driven net
read_slang -f rtl/top/top.f --top arr_top
hierarchy -check -top arr_top
proc
flatten
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$_DLATCH_* t:$_DLATCHSR_*
check -assert
stat -top arr_top
