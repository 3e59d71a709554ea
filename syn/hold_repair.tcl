# Let timing repair insert as many buffers as the unit has instances, where the flow stops at
# 20%. Every flop fed from a port needs hold delay of about the clock uncertainty plus the
# skew allowance at the fast corner, and the units with the widest input buses needed more
# than 40% of their instances as hold buffers under the earlier port clocks. The limit only
# stops a run, so a run whose hold buffers stay under 20% comes out the same without it. It
# stays until every run of the layout plan has been made under the reference-pin ports, and
# the design notes give the hold buffers of each run.
rename repair_timing_helper repair_timing_helper_flow
proc repair_timing_helper {args} {
  repair_timing_helper_flow -max_buffer_percent 100 {*}$args
}
