# Let timing repair insert buffers for up to 40% of the instances, where the flow stops at 20%.
# A flop fed from a port is held against a launch at the smallest clock insertion delay of any
# unit at the fast corner, while the unit's own tree at the slow corner arrives up to 120 ps
# later, so a unit with wide input buses needs hold buffers on most of those flops.
rename repair_timing_helper repair_timing_helper_flow
proc repair_timing_helper {args} {
  repair_timing_helper_flow -max_buffer_percent 40 {*}$args
}
