# =============================================================================
# corner_report.tcl : worst slack of each corner, routed nets
# =============================================================================

# -----------------------------------------------------------------------------
# Worst setup and hold slack
# -----------------------------------------------------------------------------
set corner_report $::env(REPORTS_DIR)/6_corner_slack.rpt
close [open $corner_report w]

foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set channel [open $corner_report a]
    puts $channel "corner $corner $delay"
    close $channel
    report_checks -path_delay $delay -corner $corner -format slack_only \
      -digits 2 >> $corner_report
  }
}

# Ten worst setup endpoints at WC
report_checks -path_delay max -corner WC -group_path_count 10 \
  -endpoint_path_count 1 -format end -digits 2 \
  > $::env(REPORTS_DIR)/6_worst_setup.rpt

# -----------------------------------------------------------------------------
# Routed nets
# -----------------------------------------------------------------------------
# A signal net with two or more pins counts as routed once it has a wire.
set net_count 0
set unrouted {}
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pin_count [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pin_count < 2} {
    continue
  }
  incr net_count
  if {[$net getWire] eq "NULL"} {
    lappend unrouted [$net getName]
  }
}

set channel [open $::env(REPORTS_DIR)/6_routed_nets.rpt w]
puts $channel "nets $net_count unrouted [llength $unrouted]"
foreach name [lrange $unrouted 0 99] {
  puts $channel "unrouted $name"
}
close $channel
