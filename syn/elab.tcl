# Elaboration check: the whole design, no latch, loop, undriven or multiply driven net
yosys -import

read_slang -f rtl/gyb_l2.f syn/macro_stubs.sv --top gyb_l2_top
hierarchy -check -top gyb_l2_top
yosys proc
opt_clean

# Latches are never intended in this design
select -assert-none {t:$dlatch} {t:$adlatch} {t:$dlatchsr} {t:$sr}
check -assert
