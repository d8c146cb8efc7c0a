# Timing model of a unit, buffered or not, for the OpenROAD run of its parent, under
# OpenSTA. Units below it enter through their own models.
set top $::env(TOP)
set out $::env(OUT)
set platform $::env(FLOW_HOME)/platforms/asap7
set clock_ps 1667

foreach group {AO INVBUF OA SIMPLE SEQ} {
  read_liberty [lindex [glob $platform/lib/NLDM/asap7sc7p5t_${group}_RVT_SS_nldm_*] 0]
}
foreach lib [lsort [glob $platform/lib/NLDM/fakeram7_*.lib $platform/lib/NLDM/fakeregfile_*.lib]] {
  read_liberty $lib
}
foreach model $::env(MODELS) {
  read_liberty $model
}

read_verilog $::env(NETLIST)
link_design $top
create_clock -name clk -period $clock_ps [get_ports clk]
set sta_recovery_removal_checks_enabled 0
write_timing_model -library_name ${top}_model -cell_name $top $out/$top.lib
