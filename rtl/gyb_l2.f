rtl/gyb_pkg.sv
rtl/gyb_secded_pkg.sv
rtl/gyb_bank_pkg.sv
rtl/gyb_port_pkg.sv
rtl/gyb_regs_pkg.sv
rtl/gyb_axi_master.sv
rtl/gyb_bank.sv
rtl/gyb_bank_arb.sv
rtl/gyb_bank_data.sv
rtl/gyb_bank_event.sv
rtl/gyb_bank_lookup.sv
rtl/gyb_bank_lost.sv
rtl/gyb_bank_maint.sv
rtl/gyb_bank_stage.sv
rtl/gyb_bank_tag.sv
rtl/gyb_err.sv
rtl/gyb_err_corr.sv
rtl/gyb_err_log.sv
rtl/gyb_err_lost.sv
rtl/gyb_err_opq.sv
rtl/gyb_err_regs.sv
rtl/gyb_err_scrub.sv
rtl/gyb_l2_top.sv
rtl/gyb_maint.sv
rtl/gyb_maint_plan.sv
rtl/gyb_maint_walk.sv
rtl/gyb_mshr.sv
rtl/gyb_mshr_alloc.sv
rtl/gyb_mshr_beats.sv
rtl/gyb_mshr_fill.sv
rtl/gyb_mshr_prio.sv
rtl/gyb_mshr_query.sv
rtl/gyb_mshr_rdq.sv
rtl/gyb_mshr_record.sv
rtl/gyb_mshr_req.sv
rtl/gyb_mshr_rr.sv
rtl/gyb_part_table.sv
rtl/gyb_port.sv
rtl/gyb_port_issue.sv
rtl/gyb_port_rd.sv
rtl/gyb_port_split.sv
rtl/gyb_port_wr.sv
rtl/gyb_ram_1r1w.sv
rtl/gyb_ram_1rw_words.sv
rtl/gyb_regs.sv
rtl/gyb_regs_apb.sv
rtl/gyb_rr_arb.sv
rtl/gyb_secded_dec.sv
rtl/gyb_secded_enc.sv
rtl/gyb_stat_counters.sv
rtl/gyb_wb_entries.sv
rtl/gyb_wb_fwd_ans.sv
rtl/gyb_wb_fwd.sv
rtl/gyb_wb_hold.sv
rtl/gyb_wb_regulator.sv
rtl/gyb_wb_rr_pick.sv
rtl/gyb_wbuf.sv
