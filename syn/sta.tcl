# Buffering, sizing and timing of one unit before placement, as the flow does.
# Units below it are cells with their timing models and placeholder LEF views.
set top $::env(TOP)
set out $::env(OUT)
set platform $::env(FLOW_HOME)/platforms/asap7
set clock_ps 1667

# PLATFORM
# The first library read sets the units, so the picosecond cell libraries go
# before the macros.
source $platform/liberty_suppressions.tcl
foreach group {AO INVBUF OA SIMPLE SEQ} {
  read_liberty [lindex [glob $platform/lib/NLDM/asap7sc7p5t_${group}_RVT_SS_nldm_*] 0]
}
foreach lib [lsort [glob $platform/lib/NLDM/fakeram7_*.lib $platform/lib/NLDM/fakeregfile_*.lib]] {
  read_liberty $lib
}
foreach model $::env(MODELS) {
  read_liberty $model
}
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach lef [lsort [glob $platform/lef/fakeram7_*.lef $platform/lef/fakeregfile_*.lef]] {
  read_lef $lef
}
foreach lef $::env(LEFS) {
  read_lef $lef
}

# DESIGN
read_verilog $::env(NETLIST)
link_design $top

# OpenROAD drops a connection to a pin that the LEF view lacks without a
# warning, which would leave paths through a unit untimed, so every bit of
# every unit's model must be a pin of its cell.
foreach cell [get_cells -quiet -filter "ref_name=~rh_*" *] {
  set master [get_property $cell ref_name]
  set names [lmap port [get_lib_pins -quiet */$master/*] {get_name $port}]
  set buses [lsort -unique [lmap bit [lsearch -all -inline $names {*\[*}] {regsub {\[.*} $bit ""}]]
  set expected [expr {[llength $names] - [llength $buses]}]
  set pins [llength [get_pins -quiet -of_objects $cell]]
  if {$expected == 0 || $pins != $expected} {
    error "[get_name $cell] ($master) links $pins pins of the $expected in its model"
  }
}

# CONSTRAINTS
# Ports get a fifth of the period for the logic outside the unit at most, and
# a tenth of it at least, for the hold checks.
create_clock -name clk -period $clock_ps [get_ports clk]
set inputs [all_inputs -no_clocks]
set_input_delay -max [expr {$clock_ps / 5}] -clock clk $inputs
set_input_delay -min [expr {$clock_ps / 10}] -clock clk $inputs
set_output_delay -max [expr {$clock_ps / 5}] -clock clk [all_outputs]
set_output_delay -min [expr {$clock_ps / 10}] -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 3.898 [all_outputs]

# Paths inside the unit are told apart from those that use the port budgets
set registers [all_registers]
foreach {name from to} [list reg2reg $registers $registers in2reg $inputs $registers \
                            reg2out $registers [all_outputs] in2out $inputs [all_outputs]] {
  if {[llength $from] > 0 && [llength $to] > 0} {
    group_path -name $name -from $from -to $to
  }
}

# The resets are buffered by the layout flow, after placement, so their
# recovery and removal checks are left to it and only data pins are timed.
set sta_recovery_removal_checks_enabled 0

# REPAIR
# The buffering and sizing that the flow does before placement
set units [get_cells -quiet -filter "ref_name=~rh_*" *]
set cells_synthesized [expr {[llength [get_cells *]] - [llength $units]}]
source $platform/setRC.tcl
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
repair_design -pre_placement
repair_timing -setup -skip_last_gasp -repair_tns 0
write_verilog $out/$top.buffered.v

# REPORT
report_checks -path_delay max -group_path_count 5 -digits 1 -fields {fanout cap slew} > $out/timing.txt
report_checks -path_delay max -group_path_count 100 -digits 1 -format end > $out/endpoints.txt
report_checks -path_delay min -group_path_count 3 -digits 1 > $out/hold.txt
set summary [open $out/timing_summary.txt w]
puts $summary "cells_synthesized $cells_synthesized"
puts $summary "cells_buffered [expr {[llength [get_cells *]] - [llength $units]}]"
puts $summary "macros [llength [get_cells -quiet -filter "ref_name=~fake*" *]]"
puts $summary "worst_setup_slack_ps [format %.1f [worst_slack -max]]"
puts $summary "total_negative_slack_ps [format %.1f [total_negative_slack -max]]"
puts $summary "worst_hold_slack_ps [format %.1f [worst_slack -min]]"
foreach group {reg2reg in2reg reg2out in2out} {
  set paths {}
  if {[sta::is_path_group_name $group]} {
    set paths [find_timing_paths -path_delay max -path_group $group -group_path_count 1]
  }
  if {[llength $paths] > 0} {
    puts $summary "${group}_slack_ps [format %.1f [get_property [lindex $paths 0] slack]]"
  } else {
    puts $summary "${group}_slack_ps none"
  }
}
close $summary
