# Corner slack and routed nets

set final_report [open $::env(REPORTS_DIR)/6_final_checks.rpt w]

# Write the worst setup and hold slack of each corner
foreach corner_name $::env(CORNERS) {
  set corner [sta::find_corner $corner_name]
  foreach {check min_max} {setup max hold min} {
    set slack [sta::time_sta_ui [sta::worst_slack_scene $corner $min_max]]
    puts $final_report [format "slack %s %s %.1f" $corner_name $check $slack]
  }
}

# Count the signal nets with two or more pins and no wire
set signal_nets 0
set unrouted_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
    puts $final_report "unrouted [$net getName]"
  }
}
puts $final_report "nets $signal_nets"
puts $final_report "unrouted_nets $unrouted_nets"
close $final_report
puts "final_checks: $signal_nets signal nets, $unrouted_nets without a wire"
