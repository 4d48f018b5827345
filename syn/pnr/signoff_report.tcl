set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# SLACK
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set slack [worst_slack -$delay -corner $corner]
    puts $report [format "slack %s %s %.2f" $corner $check $slack]
  }
}

# ROUTING
set block [ord::get_db_block]
set signal_nets 0
set unrouted_nets 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] eq "NULL" } {
    incr unrouted_nets
  }
}
puts $report "nets $signal_nets"
puts $report "unrouted $unrouted_nets"

# PORTS
foreach bterm [$block getBTerms] {
  puts $report "port [$bterm getName] [string tolower [$bterm getIoType]]"
}

# AREA
sta::redirect_string_begin
report_design_area
set area_line [sta::redirect_string_end]
puts $report "design_area [string trim $area_line]"
close $report
