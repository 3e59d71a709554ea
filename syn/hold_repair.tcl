# Let timing repair insert as many buffers as the unit has instances, where the flow stops at
# 20%. The slow-corner hold check of a flop fed from a port starts from the port clock's early
# latency, the smallest insertion delay of any unit at the fast corner, while the unit's own
# tree at the slow corner arrives up to 170 ps later. Every such flop then needs a chain of
# hold buffers, and with 128-bit input buses the count passes 40% of the instances.
rename repair_timing_helper repair_timing_helper_flow
proc repair_timing_helper {args} {
  repair_timing_helper_flow -max_buffer_percent 100 {*}$args
}
