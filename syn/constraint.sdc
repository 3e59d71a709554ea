set clock_period 1739

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# PORT BUDGETS
# Share of the period spent outside the design on each port. A port that a flop drives in
# the block (input) or that ends at a flop in the block (output) gets the flop share, clock to
# output or setup plus the wire between units. Every other port gets the logic share, the
# part of the cycle that the logic on the other side of the port takes.
set flop_share 0.10
set logic_share 0.40
# Fast-corner clock to output of the driving flop
set input_min_share 0.02
# The receiving flop's hold time is about the wire delay to it
set output_min_share 0.0

# Ports of each unit wrapper that meet a flop in the block. The top-level ports face the
# SoC interconnect and keep the logic share.
set flop_inputs [dict create]
set flop_outputs [dict create]

# The SC controller drives the decoding steps from its node pipeline registers and the start
# and list size from its control flops. The step valid is decoded from its state and is a
# feed-through.
dict set flop_inputs atl_path_syn {leaf_start leaf_lsize leaf_frozen leaf_cost* leaf_hard*}
dict set flop_outputs atl_path_syn {}

if {[info exists ::env(DESIGN_NAME)]} {
  set design $::env(DESIGN_NAME)
} else {
  set design [get_name [current_design]]
}

proc ports_of {patterns direction} {
  set found {}
  foreach pattern $patterns {
    foreach port [get_ports -quiet $pattern] {
      if {[get_property $port direction] eq $direction} { lappend found $port }
    }
  }
  return $found
}

set data_inputs [all_inputs -no_clocks]
set_input_delay -max [expr {$clock_period * $logic_share}] -clock clk $data_inputs
set_input_delay -min [expr {$clock_period * $input_min_share}] -clock clk $data_inputs
set_output_delay -max [expr {$clock_period * $logic_share}] -clock clk [all_outputs]
set_output_delay -min [expr {$clock_period * $output_min_share}] -clock clk [all_outputs]

if {[dict exists $flop_inputs $design]} {
  set ports [ports_of [dict get $flop_inputs $design] input]
  if {[llength $ports] > 0} {
    set_input_delay -max [expr {$clock_period * $flop_share}] -clock clk $ports
  }
}
if {[dict exists $flop_outputs $design]} {
  set ports [ports_of [dict get $flop_outputs $design] output]
  if {[llength $ports] > 0} {
    set_output_delay -max [expr {$clock_period * $flop_share}] -clock clk $ports
  }
}

# The Q-channel request is asynchronous and enters through a two-flop synchronizer.
if {[llength [get_ports -quiet qreq_n]] > 0} {
  set_false_path -from [get_ports qreq_n]
}
