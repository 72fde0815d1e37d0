# ASAP7 times are in picoseconds
set clk_period 2604.0
create_clock -name core_clk -period $clk_period [get_ports i_clk]

set inputs  [delete_from_list [all_inputs] [get_ports i_clk]]
set outputs [all_outputs]

# BOUNDARY CELLS
# Every port is driven by a BUFx2 and loaded with 8 fF, about four BUFx2 inputs and 30 um of
# wire between units.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 8.0 $outputs

# EXTERNAL INTERFACE
# AXI4 slave and master, APB4, interrupts and reset: the integrating system launches and
# captures them within 40% of the period, changes no input earlier than 5% after the clock and
# needs no hold time at the outputs. A unit run starts from these on every port.
set_input_delay  -clock core_clk -max [expr {0.40 * $clk_period}] $inputs
set_input_delay  -clock core_clk -min [expr {0.05 * $clk_period}] $inputs
set_output_delay -clock core_clk -max [expr {0.40 * $clk_period}] $outputs
set_output_delay -clock core_clk -min 0.0 $outputs

# UNIT BOUNDARIES
# Each signal between units has an arrival time at the driver's pin, as a fraction of the
# period: the driver's output maximum is the period less the arrival and the receiver's input
# maximum is the arrival, plus 5% where the top level puts gates between them (request
# routing, the port grant OR, the result select, the AND of the init flags). So each pair of
# budgets covers the clock. Those gates and the wires between units are timed only in the
# whole-design run. Every such signal changes no earlier than 20 ps after the clock reaches the
# unit's flops: the receiver's input minimum and the driver's output minimum (negative, a hold
# time at the driver) state that figure once.
#
# Unit budgets count from the clock at one flop of the unit, so after clock tree synthesis they
# carry the unit's own insertion delay at each corner, as the launch on the other side does in
# the assembled design, where one balanced tree clocks both. Counted from the ideal clock, the
# receiver would have to pad every input by the whole insertion delay (about 100 ps at WC).
# Before clock tree synthesis that flop's clock is ideal and the figures are as written.
set arrival(FLOP)  0.10 ;# straight from a flop: clock-to-q and a buffer
set arrival(REG)   0.20 ;# from a RAM macro, or a few gates from flops
set arrival(CFG)   0.15 ;# configuration flops, and retired-way flops passed through the registers
set arrival(EXT)   0.45 ;# external input passed on through at most one gate
set arrival(LOGIC) 0.45 ;# logic on registers: selects, decodes, compares
set arrival(APB)   0.50 ;# APB access passed on to the error unit's registers
set arrival(EXTP)  0.55 ;# external handshakes or pushes through a few gates
set arrival(START) 0.60 ;# maintenance start: APB address decode and the retirement lock check
set arrival(GRANT) 0.75 ;# bank arbiter's grants and readies, combinational from requests
set glue           0.05
set hold_min       20.0

# Clock pin of one flop, the first by name, for the unit budgets
proc reference_clock_pin {} {
  set names {}
  foreach pin [all_registers -edge_triggered -clock_pins] {
    set name [get_full_name $pin]
    if {[string match */CLK $name]} {
      lappend names $name
    }
  }
  if {[llength $names] == 0} {
    error "constraint.sdc: no flop clock pin for the unit budgets"
  }
  return [get_pins [lindex [lsort $names] 0]]
}

proc budget_ports {names} {
  set ports {}
  foreach name $names {
    set matched [get_ports -quiet $name]
    if {[llength $matched] == 0} {
      error "constraint.sdc: no port $name"
    }
    set ports [concat $ports $matched]
  }
  return $ports
}

# Rows of direction, class, top-level gates (1 or 0) and port names
proc unit_budget {rows} {
  global arrival glue hold_min clk_period budgeted
  set reference [reference_clock_pin]
  foreach row $rows {
    lassign $row dir class gates names
    set ports [budget_ports $names]
    set at [expr {($arrival($class) + $gates * $glue) * $clk_period}]
    if {$dir eq "in"} {
      set_input_delay -clock core_clk -max $at -reference_pin $reference $ports
      set_input_delay -clock core_clk -min $hold_min -reference_pin $reference $ports
    } else {
      set_output_delay -clock core_clk -max [expr {$clk_period - $at}] -reference_pin $reference \
        $ports
      set_output_delay -clock core_clk -min [expr {-$hold_min}] -reference_pin $reference $ports
    }
    foreach port $ports {
      set budgeted([get_full_name $port]) 1
    }
  }
}

# PORT SLICE
# Offer registers, write data and strobes from the data buffer macro; grants through the OR of
# four banks, results through the result select, the enable through the AND of init flags
set unit_rows(gyb_port) {
  {out FLOP  0 {o_req_valid o_req_bank}}
  {out REG   0 {o_req}}
  {in  REG   1 {i_enable}}
  {in  FLOP  1 {i_rsp_valid i_rsp i_wake_valid i_wake}}
  {in  FLOP  0 {i_free_evt}}
  {in  CFG   0 {i_cfg}}
  {in  GRANT 1 {i_req_grant}}
}

# BANK ARBITER
# Grants and readies are combinational from the port requests, the fill and the internal ops
# (translation, held-set compare, round robin), so their arrival is the requests' plus the
# arbiter's own path
set unit_rows(gyb_bank_arb) {
  {in  FLOP  1 {i_req_valid}}
  {in  REG   0 {i_req i_init_done i_fill i_hold i_restrict i_err_valid i_err}}
  {in  FLOP  0 {i_fill_valid i_port_held i_maint_valid i_maint}}
  {in  CFG   0 {i_cfg}}
  {out GRANT 0 {o_req_grant o_maint_ready o_err_ready}}
  {out REG   0 {o_fill_slot}}
  {out FLOP  0 {o_op_valid o_op}}
}

# BANK
# Pipeline registers out; the victim staging output selects one of two lines, and the init
# flag is the inverse of a flop that fans out across the bank
set unit_rows(gyb_bank) {
  {in  FLOP  0 {i_op_valid i_op i_ans_valid i_ans i_lost}}
  {in  REG   0 {i_fill_line i_mctx}}
  {in  LOGIC 0 {i_stage_ready}}
  {out FLOP  0 {o_alloc_valid o_alloc o_mshr_free_valid o_mshr_free_idx o_rsp_valid o_rsp
                o_stat o_maint_valid o_maint o_err o_inj_drop}}
  {out REG   0 {o_init_done o_stage_valid o_stage}}
}

# MSHR UNIT
# The fill fields and line come from register-file macros; read offers are formed from entry
# state and the lost-line guard; DRAM beats pass through the master unregistered
set unit_rows(gyb_mshr) {
  {in  FLOP  0 {i_cmd i_alloc_valid i_alloc i_mshr_free_valid i_mshr_free_idx i_port_offer
                i_fwd_ans i_fwdq_ans i_fwd_valid i_wb_done i_wb_free i_rd_ready i_lost
                i_lost_new}}
  {in  REG   0 {i_fwd i_fill_slot}}
  {in  EXT   0 {i_rbeat_valid i_rbeat}}
  {in  CFG   0 {i_cfg}}
  {in  GRANT 1 {i_port_grant}}
  {out FLOP  0 {o_ans_valid o_ans o_wb_open_valid o_wb_open o_fill_valid o_fill_ports
                o_fwdq_valid o_fwdq o_free_evt o_rd_timeout_evt o_rd_error_evt o_err}}
  {out FLOP  0 {o_wb_dep_valid o_wb_dep}}
  {out REG   0 {o_fill o_fill_line o_busy o_unusable o_rd_live}}
  {out LOGIC 0 {o_rd_valid o_rd}}
}

# WRITEBACK BUFFER AND MASTER
# The staging grant picks a bank from the staging requests; R beats are the DRAM's
set unit_rows(gyb_wbuf) {
  {in  FLOP  0 {i_cmd i_wb_open_valid i_wb_open i_alloc_valid i_alloc i_ans_valid i_ans
                i_fwdq_valid i_fwdq i_hold_rel_ans}}
  {in  FLOP  0 {i_wb_dep_valid i_wb_dep}}
  {in  REG   0 {i_stage_valid i_stage i_rd_live}}
  {in  LOGIC 0 {i_rd_valid i_rd}}
  {in  CFG   0 {i_cfg}}
  {out FLOP  0 {o_wb_free o_fwd_ans o_fwdq_ans o_fwd_valid o_wb_done o_rd_ready o_hold_rel
                o_wr_timeout_evt o_wr_error_evt o_err}}
  {out REG   0 {o_fwd}}
  {out LOGIC 0 {o_stage_ready o_hold_status}}
  {out EXT   0 {o_rbeat_valid o_rbeat}}
}

# AXI MASTER
# Ports to the rest of the writeback buffer, which its own run times in full
set unit_rows(gyb_axi_master) {
  {in  REG   0 {i_ar i_aw i_aw_entry i_ram_gnt i_ram_lost i_ram_data i_ram_strb i_ram_poison
                i_r_block}}
  {in  LOGIC 0 {i_ar_push i_aw_push}}
  {out EXT   0 {o_b_valid o_b_id o_b_resp o_rbeat_valid o_rbeat}}
  {out EXTP  0 {o_ar_room_nxt o_aw_room_nxt o_aw_fire o_aw_fire_entry o_ram_req o_ram_wait
                o_ram_entry o_w_taken}}
}

# ERROR UNIT
# Op requests leave the op queues through a select; the retirement valid selects the way's
# retired bit from the configuration
set unit_rows(gyb_err) {
  {in  REG   1 {i_init_done}}
  {in  FLOP  0 {i_bank_err i_mshr_err i_wbuf_err i_hold_rel i_inj_drop}}
  {in  LOGIC 0 {i_hold_status}}
  {in  START 0 {i_retire_ack}}
  {in  CFG   0 {i_cfg}}
  {in  GRANT 0 {i_iop_ready}}
  {in  APB   0 {i_ereg}}
  {out FLOP  0 {o_hold_rel_ans o_lost o_lost_new o_ce_evt o_ue_evt o_retire}}
  {out REG   0 {o_iop_valid o_iop}}
  {out LOGIC 0 {o_retire_valid}}
  {out FLOP  0 {o_ereg}}
}

# MAINTENANCE ENGINE
# A start comes from the APB access or a retirement request; op requests leave the walkers'
# registers
set unit_rows(gyb_maint) {
  {in  START 0 {i_start i_cmd}}
  {in  REG   0 {i_shadow i_shadow_pool}}
  {in  FLOP  0 {i_rsp_valid i_rsp}}
  {in  CFG   0 {i_cfg}}
  {in  GRANT 0 {i_iop_ready}}
  {out FLOP  0 {o_status o_retired o_iop_valid o_iop}}
  {out REG   0 {o_swap o_hold o_restrict o_ctx}}
}

# REGISTERS
# The APB access is passed to the error unit, whose registered answer comes back to PRDATA
set unit_rows(gyb_regs) {
  {in  REG   1 {i_init_done}}
  {in  FLOP  0 {i_stat i_rd_timeout_evt i_rd_error_evt i_wr_timeout_evt i_wr_error_evt
                i_maint_status i_retired i_ce_evt i_ue_evt i_retire}}
  {in  REG   0 {i_mshr_busy i_mshr_unusable i_maint_swap}}
  {in  LOGIC 0 {i_retire_valid}}
  {in  FLOP  0 {i_ereg}}
  {out FLOP  0 {o_cmd}}
  {out REG   0 {o_shadow o_shadow_pool}}
  {out CFG   0 {o_cfg}}
  {out START 0 {o_maint_start o_maint_cmd o_retire_ack}}
  {out APB   0 {o_ereg}}
}

# A unit run applies its rows over the external budgets, and every port that is not on the
# external interface must have a row.
set external(gyb_port) {i_aw* i_ar* o_awready o_arready i_wvalid i_wdata i_wstrb i_wlast
  o_wready o_bvalid o_bid o_bresp o_buser i_bready o_rvalid o_rid o_rdata o_rresp o_rlast
  o_ruser i_rready}
set external(gyb_wbuf)       {i_m_* o_m_*}
set external(gyb_axi_master) {i_m_* o_m_*}
set external(gyb_regs)       {i_p* o_p* o_irq_*}

set top [current_design]
if {[info exists unit_rows($top)]} {
  unit_budget $unit_rows($top)
  set patterns {i_clk i_rst_n}
  if {[info exists external($top)]} {
    set patterns [concat $patterns $external($top)]
  }
  foreach port [get_ports *] {
    set name [regsub {\[[0-9]+\]$} [get_full_name $port] {}]
    set known [info exists budgeted([get_full_name $port])]
    foreach pattern $patterns {
      set known [expr {$known || [string match $pattern $name]}]
    }
    if {!$known} {
      error "constraint.sdc: $top port $name has no budget"
    }
  }
}
