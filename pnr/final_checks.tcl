set check_file $::env(REPORTS_DIR)/6_pnr_checks.rpt
set channel [open $check_file w]

# routing
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $channel "unrouted nets: $unrouted"
puts $channel "design routed: [design_is_routed]"
close $channel

# worst paths at each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set channel [open $check_file a]
    puts $channel "corner $corner $check"
    close $channel
    report_checks -path_delay $delay -corner $corner -group_path_count 3 -format full >> $check_file
  }
}
