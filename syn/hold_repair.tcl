# Let timing repair insert as many buffers as the unit has instances, where the flow stops at
# 20%. Every flop fed from a port needs hold delay of about the clock uncertainty plus the
# skew allowance at the fast corner. The LLR store, scheduler, result writer, register and tile
# deinterleaver runs end with more hold buffers than 20% of their cells. The limit only stops a
# run, so a run that stays under 20% comes out the same without it.
rename repair_timing_helper repair_timing_helper_flow
proc repair_timing_helper {args} {
  repair_timing_helper_flow -max_buffer_percent 100 {*}$args
}
