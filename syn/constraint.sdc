set clock_period 1739
set input_max_pct 0.40
set input_min_pct 0.05
set output_max_pct 0.40
set output_min_pct 0.05

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

set data_inputs [all_inputs -no_clocks]
set_input_delay -max [expr {$clock_period * $input_max_pct}] -clock clk $data_inputs
set_input_delay -min [expr {$clock_period * $input_min_pct}] -clock clk $data_inputs
set_output_delay -max [expr {$clock_period * $output_max_pct}] -clock clk [all_outputs]
set_output_delay -min [expr {$clock_period * $output_min_pct}] -clock clk [all_outputs]

# The Q-channel request is asynchronous and enters through a two-flop synchronizer.
if {[llength [get_ports -quiet qreq_n]] > 0} {
  set_false_path -from [get_ports qreq_n]
}
