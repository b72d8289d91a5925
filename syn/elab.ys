# Elaboration check of the whole design: no latch, loop, undriven or multiply driven net
read_slang -I rtl/include -I rtl/upd -I rtl/vec -f rtl/qn_top.f --top qn_top
hierarchy -check -top qn_top
proc
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert
