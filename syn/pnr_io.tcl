# CLOCK PIN
set die [ord::get_die_area]
set middle [expr {([lindex $die 1] + [lindex $die 3]) / 2.0}]
set_io_pin_constraint -pin_names clk -region left:[expr {$middle - 1.0}]-[expr {$middle + 1.0}]
