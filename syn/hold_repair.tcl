# Timing repair hook of the layout flow, sourced before clock tree synthesis and before global
# routing, where the flow repairs setup and then hold.
#
# Let timing repair insert as many buffers as the unit has instances, where the flow stops at
# 20%. Every flop fed from a port needs hold delay of about the clock uncertainty plus the
# skew allowance at the fast corner. The LLR store, scheduler, result writer, register and tile
# deinterleaver runs end with more hold buffers than 20% of their cells. The limit only stops a
# run, so a run that stays under 20% comes out the same without it.
#
# MACRO_HOLD_SLACK_MARGIN (ps), where a run sets it, is the hold margin that repair aims for at
# the pins of the RAM macros, in place of HOLD_SLACK_MARGIN. For the length of the repair the
# macros' clock pins carry that much more hold uncertainty, which is removed again before the
# flow writes its constraints, so every later report checks the SDC as written.
rename repair_timing_helper repair_timing_helper_flow

proc macro_pins {} {
  set clock_pins {}
  set data_pins {}
  foreach inst [[ord::get_db_block] getInsts] {
    if {![[$inst getMaster] isBlock]} { continue }
    foreach pin [get_pins -of_objects [get_cells [$inst getName]]] {
      if {[get_property $pin is_clock]} {
        lappend clock_pins $pin
      } elseif {[get_property $pin direction] eq "input"} {
        lappend data_pins $pin
      }
    }
  }
  return [list $clock_pins $data_pins]
}

# Worst hold slack at the given pins
proc hold_slack {pins} {
  set path [find_timing_paths -path_delay min -to $pins]
  if {[llength $path] == 0} { error "hold_repair.tcl: no hold path to the macro pins" }
  return [get_property [lindex $path 0] slack]
}

proc repair_timing_helper {args} {
  set macro_clock_pins {}
  if {[info exists ::env(MACRO_HOLD_SLACK_MARGIN)]} {
    lassign [macro_pins] macro_clock_pins macro_data_pins
    if {[llength $macro_clock_pins] == 0} { error "hold_repair.tcl: the run has no macro" }
    # The clock's hold uncertainty at the macros, from the slack it takes from their paths
    set slack_with [hold_slack $macro_data_pins]
    set_clock_uncertainty -hold 0 $macro_clock_pins
    set uncertainty [expr {[hold_slack $macro_data_pins] - $slack_with}]
    set extra [expr {$::env(MACRO_HOLD_SLACK_MARGIN) - $::env(HOLD_SLACK_MARGIN)}]
    puts "hold_repair.tcl: macro clock pins hold uncertainty $uncertainty + $extra ps for repair"
    set_clock_uncertainty -hold [expr {$uncertainty + $extra}] $macro_clock_pins
  }
  repair_timing_helper_flow -max_buffer_percent 100 {*}$args
  if {[llength $macro_clock_pins] > 0} {
    unset_clock_uncertainty -hold $macro_clock_pins
  }
}
