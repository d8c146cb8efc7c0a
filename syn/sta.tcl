set top $::env(TOP)
set out build/synth/$top
set platform $::env(FLOW_HOME)/platforms/asap7

# The first library read sets the units, so the picosecond cell libraries go before the macros
foreach lib [lsort [glob build/synth/lib/asap7sc7p5t_*]] {
  read_liberty $lib
}
foreach lib [lsort [glob $platform/lib/NLDM/fakeram7_*.lib $platform/lib/NLDM/fakeregfile_*.lib]] {
  read_liberty $lib
}
read_verilog $out/$top.v
link_design $top

create_clock -name clk -period 1667 [get_ports clk]
set data_inputs [lsearch -all -inline -not -exact [all_inputs] [get_ports clk]]
set_input_delay 0 -clock clk $data_inputs
set_output_delay 0 -clock clk [all_outputs]

# Resets are not buffered before placement, so their paths are left to the layout flow.
# That covers the synchronized internal resets too, whose recovery checks are off here.
if {[llength [get_ports -quiet rst_n]] > 0} {
  set_false_path -from [get_ports rst_n]
}
set sta_recovery_removal_checks_enabled 0

# REPORT
report_checks -path_delay max -group_path_count 5 -digits 1 > $out/timing.txt
set summary [open $out/summary.txt w]
puts $summary "top $top"
puts $summary "cells [llength [get_cells *]]"
puts $summary "macros [llength [get_cells -quiet -filter "ref_name=~fake*" *]]"
puts $summary "worst_setup_slack_ps [format %.1f [worst_slack -max]]"
close $summary
