# Sign-off figures of the routed layout, one per line

set signoff [open $::env(REPORTS_DIR)/6_signoff.rpt w]
foreach corner $::env(CORNERS) {
  puts $signoff [format "setup_slack %s %.1f" $corner [worst_slack -max -corner $corner]]
  puts $signoff [format "hold_slack %s %.1f" $corner [worst_slack -min -corner $corner]]
}
puts $signoff "routed [design_is_routed]"
puts $signoff "wiring_faults [check_wiring]"
close $signoff
