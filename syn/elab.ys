# Whole-design elaboration check: no latch, loop, undriven or multiply driven net
# Checker modules carry concurrent SVA, which this reader does not take, so design.f leaves them out
read_slang -f design.f --top arr_top
hierarchy -check -top arr_top
proc
flatten
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$_DLATCH_* t:$_DLATCHSR_*
check -assert
stat -top arr_top
