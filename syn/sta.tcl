# DESIGN
foreach lib $env(STA_LIB_FILES) {
  read_liberty $lib
}
read_verilog $env(STA_NETLIST)
link_design $env(STA_TOP)
read_sdc $env(STA_SDC)

# The reset net is buffered only at placement, so synthesis times data pins alone
set_false_path -from [get_ports i_rst_n]

set reports $env(STA_REPORTS)
set top $env(STA_TOP)

# Units are the top-level instances, and a unit run groups by its own instances
if {$top eq "gyb_l2_top"} {
  set units {g_port g_bank.u_arb g_bank.u_bank u_mshr u_wbuf u_regs top}
} else {
  set units {}
  foreach cell [get_cells *] {
    if {[get_property $cell is_hierarchical]} {
      regsub -all {\[[0-9]+\]} [get_full_name $cell] {} unit
      if {[lsearch -exact $units $unit] < 0} {
        lappend units $unit
      }
    }
  }
  lappend units top
}

proc unit_of {name} {
  global top units
  if {$top ne "gyb_l2_top"} {
    regsub -all {\[[0-9]+\]} [lindex [split $name /] 0] {} first
    if {[string first / $name] > 0 && [lsearch -exact $units $first] >= 0} {
      return $first
    }
    return top
  }
  if {[regexp {^g_port} $name]} { return g_port }
  if {[regexp {^g_bank[^/]*u_arb} $name]} { return g_bank.u_arb }
  if {[regexp {^g_bank[^/]*u_bank} $name]} { return g_bank.u_bank }
  foreach unit {u_mshr u_wbuf u_regs} {
    if {[string match "${unit}*" $name]} { return $unit }
  }
  return top
}

# Bus name of a pin, with bit and instance indices removed
proc family_of {name} {
  regsub {/[^/]+$} $name {} name
  regsub -all {\$[^/]*} $name {} name
  regsub -all {\[[0-9]+\]} $name {[*]} name
  regsub -all {(\[\*\])+$} $name {} name
  return $name
}

# CELLS PER UNIT
foreach unit $units {
  set cells($unit) 0
  set flops($unit) 0
  set macros($unit) 0
}
array set macro_count {}
set total_cells 0
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical]} {
    continue
  }
  set unit [unit_of [get_full_name $cell]]
  set ref [get_property $cell ref_name]
  incr cells($unit)
  incr total_cells
  if {[string match "DFF*" $ref] || [string match "DH*" $ref] || [string match "DL*" $ref]} {
    incr flops($unit)
  }
  if {[string match "fake*" $ref]} {
    incr macros($unit)
    if {![info exists macro_count($ref)]} {
      set macro_count($ref) 0
    }
    incr macro_count($ref)
  }
}

# ENDPOINTS
set path_ends [find_timing_paths -path_delay max -group_path_count 1000000 \
  -endpoint_path_count 1 -sort_by_slack]
set endpoints 0
set failing 0
foreach unit $units {
  set fails($unit) 0
}
foreach path_end $path_ends {
  set slack [get_property $path_end slack]
  set start_pin [get_property $path_end startpoint]
  set end_pin [get_property $path_end endpoint]
  set start [get_full_name $start_pin]
  set end [get_full_name $end_pin]
  set unit [unit_of $end]
  incr endpoints
  if {$slack < 0} {
    incr failing
    incr fails($unit)
  }
  if {![info exists worst($unit)]} {
    set worst($unit) [list $slack $start $end]
  }
  set family "[family_of $start] -> [family_of $end]"
  if {![info exists family_worst($family)]} {
    set family_worst($family) [list $slack [unit_of $start] $unit $start $end]
    set family_pins($family) [list $start_pin $end_pin]
    lappend families $family
  }
}

# INTERNAL PATHS
# Register and macro launches only, so the port budgets do not hide them
set launch [concat [all_registers -clock_pins] [get_pins -hierarchical -quiet {*/clk */rclk */wclk}]]
set internal_ends [find_timing_paths -path_delay max -from $launch -group_path_count 1000000 \
  -endpoint_path_count 1 -sort_by_slack]
set internal_worst ""
set internal_families {}
foreach path_end $internal_ends {
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  if {[string first / $end] < 0} {
    continue
  }
  set slack [get_property $path_end slack]
  if {$internal_worst eq ""} {
    set internal_worst $slack
  }
  set family "[family_of $start] -> [family_of $end]"
  if {![info exists internal_worst_of($family)]} {
    set internal_worst_of($family) [list $slack [unit_of $start] [unit_of $end] $start $end]
    lappend internal_families $family
  }
}

# SUMMARY
set worst_slack [expr {[sta::worst_slack_cmd max] * 1e12}]
set tns [expr {[sta::total_negative_slack_cmd max] * 1e12}]
set out [open $reports/summary.rpt w]
puts $out "SUMMARY"
puts $out [format "%-26s %s" design $top]
puts $out [format "%-26s %s" corner WC]
puts $out [format "%-26s %.1f" clock_period_ps [get_property [get_clocks core_clk] period]]
puts $out [format "%-26s %.1f" worst_setup_slack_ps $worst_slack]
puts $out [format "%-26s %.1f" tns_ps $tns]
puts $out [format "%-26s %s" worst_internal_slack_ps \
  [expr {$internal_worst eq "" ? "-" : [format %.1f $internal_worst]}]]
puts $out [format "%-26s %d" endpoints $endpoints]
puts $out [format "%-26s %d" failing_endpoints $failing]
puts $out [format "%-26s %d" total_cells $total_cells]
foreach ref [lsort [array names macro_count]] {
  puts $out [format "%-26s %d" "macro:$ref" $macro_count($ref)]
}
close $out

# UNITS
set out [open $reports/units.rpt w]
puts $out "UNITS"
puts $out [format "%-15s %8s %7s %6s %8s %10s  %s" unit cells flops macros failing worst_ps "worst path"]
foreach unit $units {
  if {[info exists worst($unit)]} {
    lassign $worst($unit) slack start end
    set path "$start -> $end"
    set slack [format %.1f $slack]
  } else {
    set path -
    set slack -
  }
  puts $out [format "%-15s %8d %7d %6d %8d %10s  %s" $unit $cells($unit) $flops($unit) \
    $macros($unit) $fails($unit) $slack $path]
}
close $out

# WORST PATH FAMILIES
set out [open $reports/worst_paths.rpt w]
puts $out "WORST PATHS"
puts $out [format "%4s %10s %-15s %-15s  %s" rank slack_ps start_unit end_unit "start -> end"]
set rank 0
foreach family $families {
  incr rank
  if {$rank > 10} {
    break
  }
  lassign $family_worst($family) slack start_unit end_unit start end
  puts $out [format "%4d %10.1f %-15s %-15s  %s -> %s" $rank $slack $start_unit $end_unit $start $end]
}

puts $out ""
puts $out "WORST INTERNAL PATHS"
set rank 0
foreach family $internal_families {
  incr rank
  if {$rank > 10} {
    break
  }
  lassign $internal_worst_of($family) slack start_unit end_unit start end
  puts $out [format "%4d %10.1f %-15s %-15s  %s -> %s" $rank $slack $start_unit $end_unit $start $end]
}
close $out

# PATH DETAIL
set rank 0
set out_file $reports/worst_paths_detail.rpt
file delete $out_file
foreach family $families {
  incr rank
  if {$rank > 10} {
    break
  }
  lassign $family_pins($family) start_pin end_pin
  report_checks -path_delay max -from $start_pin -to $end_pin \
    -fields {fanout slew cap} -digits 1 >> $out_file
}

foreach file {summary units worst_paths} {
  puts [read [open $reports/$file.rpt]]
}
