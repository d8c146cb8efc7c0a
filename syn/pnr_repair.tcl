# Lets the flow's timing repair after global routing insert as many buffers as
# the unit has cells. Every input bit that reaches a flop straight from a port
# must be delayed by the clock tree's insertion delay less the 166 ps minimum
# input delay (about 190 ps at WC on rh_sort_read_rank), and on units with
# thousands of such bits the flow's default cap of a fifth of the cells stops
# the hold repair before it is done (RSZ-0060).
if {[info procs flow_repair_timing_helper] eq ""} {
  rename repair_timing_helper flow_repair_timing_helper
  proc repair_timing_helper {args} {
    flow_repair_timing_helper {*}$args -max_buffer_percent 100
  }
}
