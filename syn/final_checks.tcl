# Figures of the routed design for the layout summary, taken after extraction

set checks [open $::env(REPORTS_DIR)/6_checks.txt w]

# WORST SLACK AT EACH CORNER
foreach corner {WC BC} {
  puts $checks "setup_slack_ps $corner [worst_slack -max -corner $corner]"
  puts $checks "hold_slack_ps $corner [worst_slack -min -corner $corner]"
}

# UNROUTED NETS
# A signal net with two or more pins and no wire is open.
set open_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial]} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr open_nets
  }
}
puts $checks "unrouted_nets $open_nets"
close $checks
