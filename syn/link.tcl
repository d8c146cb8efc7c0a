# Timing models and linked timing under OpenSTA. A unit's buffered netlist is
# turned into a timing model, and a parent is timed with the models of the
# units below it, which keeps the full-size top well inside the memory limit.
set top $::env(TOP)
set out $::env(OUT)
set platform $::env(FLOW_HOME)/platforms/asap7
set clock_ps 1667

# PLATFORM AND MODELS
foreach group {AO INVBUF OA SIMPLE SEQ} {
  read_liberty [lindex [glob $platform/lib/NLDM/asap7sc7p5t_${group}_RVT_SS_nldm_*] 0]
}
foreach lib [lsort [glob $platform/lib/NLDM/fakeram7_*.lib $platform/lib/NLDM/fakeregfile_*.lib]] {
  read_liberty $lib
}
foreach model $::env(MODELS) {
  read_liberty $model
}

# DESIGN
foreach netlist $::env(NETLISTS) {
  read_verilog $netlist
}
link_design $top
create_clock -name clk -period $clock_ps [get_ports clk]
set sta_recovery_removal_checks_enabled 0

# A unit's model is written without constraints, a parent is also reported
if {$::env(MODE) eq "link"} {
  # CONSTRAINTS
  # As for a single unit: a fifth of the period outside at most, a tenth at least
  set inputs [all_inputs -no_clocks]
  set_input_delay -max [expr {$clock_ps / 5}] -clock clk $inputs
  set_input_delay -min [expr {$clock_ps / 10}] -clock clk $inputs
  set_output_delay -max [expr {$clock_ps / 5}] -clock clk [all_outputs]
  set_output_delay -min [expr {$clock_ps / 10}] -clock clk [all_outputs]
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
  set_load 3.898 [all_outputs]

  set registers [all_registers]
  foreach {name from to} [list reg2reg $registers $registers in2reg $inputs $registers \
                              reg2out $registers [all_outputs] in2out $inputs [all_outputs]] {
    if {[llength $from] > 0 && [llength $to] > 0} {
      group_path -name $name -from $from -to $to
    }
  }

  # REPORT
  report_checks -path_delay max -group_path_count 5 -digits 1 -fields {fanout cap slew} > $out/timing.txt
  report_checks -path_delay max -group_path_count 100 -digits 1 -format end > $out/endpoints.txt
  report_checks -path_delay min -group_path_count 3 -digits 1 > $out/hold.txt
  set cells [expr {[llength [get_cells *]] - [llength [get_cells -quiet -filter "ref_name=~rh_*" *]]}]
  set summary [open $out/timing_summary.txt w]
  puts $summary "cells_synthesized $cells"
  puts $summary "cells_buffered $cells"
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
}

# The parent of this unit is timed with its model
write_timing_model -library_name ${top}_model -cell_name $top $out/$top.lib
