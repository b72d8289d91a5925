# Elaboration check of the whole design: no latch, loop, undriven or multiply driven net
read_slang -I rtl/include -I rtl/upd -I rtl/vec -f rtl/qn_top.f --top qn_top
hierarchy -check -top qn_top
proc
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert

# No output port may share a net with an asynchronous reset, so no port is part of the reset tree
flatten
opt_clean
select -assert-none t:$aldff %ci1:+[ALOAD] t:$adff %ci1:+[ARST] %u t:$aldff t:$adff %u %d %a o:* %i
