# Unit test of the writeback buffer: make [SEED=n] [RAM=path of the 1R1W RAM model]
ROOT  ?= ../../..
RAM   ?= $(ROOT)/rtl/gyb_ram_1r1w.sv
SEED  ?= 1
OUT   ?= obj_dir
RTL    = $(ROOT)/rtl/gyb_pkg.sv $(RAM) $(ROOT)/rtl/gyb_wb_rr_pick.sv \
         $(ROOT)/rtl/gyb_wb_regulator.sv $(ROOT)/rtl/gyb_wb_entries.sv \
         $(ROOT)/rtl/gyb_wb_fwd.sv $(ROOT)/rtl/gyb_axi_master.sv $(ROOT)/rtl/gyb_wbuf.sv

.PHONY: run build clean

run: build
	$(OUT)/Vtb_gyb_wbuf +seed=$(SEED)

build:
	verilator --binary --timing --assert -j 4 -Wno-fatal -Wno-lint -Wno-style \
	  --top-module tb_gyb_wbuf --Mdir $(OUT) -o Vtb_gyb_wbuf $(RTL) tb_gyb_wbuf.sv

clean:
	rm -rf $(OUT)
