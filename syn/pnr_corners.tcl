# DESIGN
define_corners WC BC
foreach lib $env(GYB_WC_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $env(GYB_BC_LIBS) {
  read_liberty -corner BC $lib
}
read_db $env(GYB_RESULTS)/6_final.odb
read_sdc $env(GYB_RESULTS)/6_final.sdc
read_spef $env(GYB_RESULTS)/6_final.spef
set_propagated_clock [all_clocks]

set out [open $env(GYB_REPORT) w]
puts $out "CORNERS"

# ROUTED NETS
# Every signal net with two or more pins must carry routing
set signal_nets 0
set unrouted_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  set wire [$net getWire]
  if {$wire eq "" || $wire eq "NULL"} {
    incr unrouted_nets
    puts "unrouted: [$net getName]"
  }
}
puts $out [format "%-20s %d" signal_nets $signal_nets]
puts $out [format "%-20s %d" unrouted_nets $unrouted_nets]

# WORST SLACK PER CORNER
foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -corner $corner -path_delay $delay -sort_by_slack \
      -group_path_count 1 -endpoint_path_count 1]
    if {[llength $paths] == 0} {
      error "no $check path at $corner"
    }
    set path [lindex $paths 0]
    puts $out [format "%-20s %.1f %s -> %s" ${check}_slack_ps:$corner \
      [get_property $path slack] [get_full_name [get_property $path startpoint]] \
      [get_full_name [get_property $path endpoint]]]
    report_checks -corner $corner -path_delay $delay -fields {fanout slew cap} -digits 1
  }
}
close $out
