# Ports get a fifth of the period for the logic outside the unit at most, and
# a tenth of it at least, as in the synthesis timing.
set clock_ps 1667
create_clock -name clk -period $clock_ps [get_ports clk]

set inputs [all_inputs -no_clocks]
set_input_delay -max [expr {$clock_ps / 5}] -clock clk $inputs
set_input_delay -min [expr {$clock_ps / 10}] -clock clk $inputs
set_output_delay -max [expr {$clock_ps / 5}] -clock clk [all_outputs]
set_output_delay -min [expr {$clock_ps / 10}] -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 3.898 [all_outputs]
