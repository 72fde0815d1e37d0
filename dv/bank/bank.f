+incdir+dv/bank
rtl/gyb_pkg.sv
rtl/gyb_bank_pkg.sv
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeregfile_128x64.sv
rtl/gyb_secded_pkg.sv
rtl/gyb_secded_enc.sv
rtl/gyb_secded_dec.sv
rtl/gyb_ram_1r1w.sv
rtl/gyb_ram_1rw_words.sv
rtl/gyb_bank_tag.sv
rtl/gyb_bank_lookup.sv
rtl/gyb_bank_maint.sv
rtl/gyb_bank_data.sv
rtl/gyb_bank_event.sv
rtl/gyb_bank_lost.sv
rtl/gyb_bank_stage.sv
rtl/gyb_bank.sv
rtl/gyb_rr_arb.sv
rtl/gyb_bank_arb.sv
dv/bank/tb_bank.sv
