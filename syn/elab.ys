# Elaboration check of the behavioral build: no latch, loop, undriven or multiply driven net
read_slang -f rtl/bmb_sim.f --top bmb_top
hierarchy -check -top bmb_top
proc
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
flatten
check -assert
