# =============================================================================
# final_checks.tcl : routed timing per corner and unrouted nets
# =============================================================================

# Runs at the end of the final report, on the extracted parasitics. The
# flow's own figures take the worst over both corners, so each corner is
# reported here on its own for pnr/report.py.

set report_dir $::env(REPORTS_DIR)

# -----------------------------------------------------------------------------
# Timing by corner
# -----------------------------------------------------------------------------

foreach corner_name {WC BC} {
  foreach {check path_delay} {setup max hold min} {
    set prefix $report_dir/6_check_${corner_name}_${check}
    report_checks -corner $corner_name -path_delay $path_delay -group_path_count 1 \
      -format end -digits 2 > ${prefix}_worst.rpt
    report_checks -corner $corner_name -path_delay $path_delay -slack_max 0 \
      -group_path_count 1000000 -endpoint_path_count 1 -format end -digits 2 \
      > ${prefix}_negative.rpt
    report_checks -corner $corner_name -path_delay $path_delay -group_path_count 1 \
      -format full_clock_expanded -digits 2 > ${prefix}_path.rpt
  }
}

# -----------------------------------------------------------------------------
# Unrouted nets
# -----------------------------------------------------------------------------

# A signal net with two or more pins must carry a wire.
set block [ord::get_db_block]
set signal_nets 0
set unrouted_nets {}
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  set pin_count [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pin_count < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    lappend unrouted_nets [$net getName]
  }
}

set channel [open $report_dir/6_check_wiring.rpt w]
puts $channel "signal_nets $signal_nets"
puts $channel "unrouted_nets [llength $unrouted_nets]"
foreach name $unrouted_nets {
  puts $channel "unrouted $name"
}
close $channel
