# Let timing repair insert as many buffers as the unit has instances, where the flow stops at
# 20%. Every flop fed from a port needs hold delay of about the clock uncertainty plus the
# skew allowance at the fast corner. The LLR store run needs the limit (3,802 hold buffers on
# about 7,500 instances). The limit only stops a run, so every other run, whose hold buffers
# stay under 20% of its instances, comes out the same without it.
rename repair_timing_helper repair_timing_helper_flow
proc repair_timing_helper {args} {
  repair_timing_helper_flow -max_buffer_percent 100 {*}$args
}
