# Elaboration check: the whole design, no latch, loop, undriven or multiply driven net
yosys -import

read_slang -f rtl/gyb_l2.f -f rtl/macros/macros.f --top gyb_l2_top
blackbox fakeram7_2048x39 fakeregfile_128x64
hierarchy -check -top gyb_l2_top
proc
flatten
opt_clean

# Latches are never intended in this design
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert
