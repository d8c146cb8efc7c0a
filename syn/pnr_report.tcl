# Sign-off figures of the routed unit, read by the driver. The flow has
# estimated the parasitics from global routing before this runs, because the
# platform has no extraction rules.
set summary [open $::env(REPORTS_DIR)/pnr_signoff.txt w]

# ROUTING
# A signal net with two or more pins and no wire is unrouted
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [lsearch {POWER GROUND} [$net getSigType]] >= 0} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    puts "unrouted net [$net getName]"
  }
}
puts $summary "nets [llength [[ord::get_db_block] getNets]]"
puts $summary "unrouted_nets $unrouted"

# CELLS
# Taps, fillers and decaps are left out
set standard 0
set macros 0
foreach instance [[ord::get_db_block] getInsts] {
  set master [$instance getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {![is_physical_only_master $master] && ![string match DECAP* [$master getName]]} {
    incr standard
  }
}
puts $summary "cells $standard"
puts $summary "macros $macros"

# TIMING
foreach corner $::env(CORNERS) {
  puts $summary "setup_slack_ps_$corner [format %.1f [worst_slack -corner $corner -max]]"
  puts $summary "hold_slack_ps_$corner [format %.1f [worst_slack -corner $corner -min]]"
  report_checks -corner $corner -path_delay max -digits 1 -group_path_count 3 \
    > $::env(REPORTS_DIR)/pnr_setup_$corner.txt
  report_checks -corner $corner -path_delay min -digits 1 -group_path_count 3 \
    > $::env(REPORTS_DIR)/pnr_hold_$corner.txt
}
close $summary
