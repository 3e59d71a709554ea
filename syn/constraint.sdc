set clock_period 1739

create_clock -name clk -period $clock_period [get_ports clk]

# PORT CLOCKS
# Every port delay is referred to the clock arrival at one reference register clock pin of
# the unit's own tree (-reference_pin), which OpenSTA evaluates at each corner. The pin stands
# for a flop of the neighbouring unit on the assembled block's one balanced clock tree. This
# is a model of the launching and capturing clock, not an easing: every share below still
# counts from the clock edge at that pin, and the skew allowance is added to each port.
# The core clock has no latency of its own. Before clock tree synthesis OpenSTA gives a
# reference-pin port its source latency and the capturing flop the ideal network latency,
# so any latency set here would reach only the ports and make the early stages optimistic.
# For an output delay OpenSTA reads the reference arrival in the data path's own early or
# late analysis, which is a few picoseconds optimistic against a strict early-late split.
# No timing derate is set in the unit runs.
set clock_uncertainty 50
set_clock_uncertainty $clock_uncertainty [get_clocks clk]

# Skew that the assembled block's clock tree must hold, at both corners, between every
# register of a unit and the reference register of each unit it exchanges data with. It is
# added in the direction that makes each check harder: maximum input and output delays
# later, minimum input delays earlier.
set skew_allowance 60.0

# PORT BUDGETS
# Share of the period spent outside the unit on each port. A port that a flop drives in the
# unit on the other side (input) or that ends at such a flop (output) gets the flop share,
# clock to output or setup plus the wire between units. A port between two units with logic
# at both ends gets half the period at each end, so the two budgets of one net add up to the
# period and units that each meet their budgets also meet together. A port of the block
# faces the SoC interconnect and gets the top share. A port whose two ends are split
# otherwise is listed below with its share at both ends.
set flop_share 0.10
set logic_share 0.50
set top_share 0.40
# Fast-corner clock to output of the driving flop
set input_min_share 0.02
# The receiving flop's hold time is about the wire delay to it
set output_min_share 0.0

# Ports of each unit wrapper that meet a flop in the block. A port counts only when the flop
# sits in the unit on the other side of the interface with no gate between them. The hold
# mux or reset gate in front of a flop counts as part of the flop, because the ASAP7 library
# has neither enable nor synchronous-reset flops, but an enable that fans out to a register
# bank is split like a net with logic at both ends. A flop that reaches the port through
# another unit's wiring, a RAM macro and a clock-gate enable all keep the logic share.
set flop_inputs [dict create]
set flop_outputs [dict create]

# Ports of each unit wrapper that are ports of the block. Every port of atl_top is one.
set top_ports [dict create]
# The reset comes straight from the block's port into every unit.
dict set top_ports atl_regs_syn {
  rst_n paddr psel penable pwrite pwdata pstrb pprot prdata pready pslverr irq
}
dict set top_ports atl_out_syn {rst_n m_axi_*}
dict set top_ports atl_llrbuf_syn {rst_n s_axis_*}
dict set top_ports atl_sched_syn {rst_n axi_ar* axi_r*}
dict set top_ports atl_pwr_syn {rst_n qreq_n s_axis_tvalid psel qaccept_n qdeny qactive}
foreach unit {
  atl_path_syn atl_sc_syn atl_crc_syn atl_psum_syn atl_cons_syn atl_rrec_syn atl_rrec_core_syn
  atl_rrec_tile_syn
} {
  dict set top_ports $unit {rst_n}
}

# Outputs of each unit wrapper that reach the power unit. They keep the skew allowance in their
# minimum delay, like the outputs of the block, so their hold is checked at both ends. So do
# the clock enables of the power unit, whose clock gates sit in atl_top outside every run.
set pwr_outputs [dict create]
dict set pwr_outputs atl_pwr_syn {llrbuf_en sched_en rrec_en cons_en core_en out_en}
dict set pwr_outputs atl_regs_syn {policy_deny start_waiting}
dict set pwr_outputs atl_llrbuf_syn {llrbuf_busy}
dict set pwr_outputs atl_out_syn {out_busy}
dict set pwr_outputs atl_sched_syn {slot_ctx_busy esc_* pwr_sched_busy drained}
dict set pwr_outputs atl_rrec_syn {rrec_busy}
dict set pwr_outputs atl_rrec_core_syn {rrec_busy}
dict set pwr_outputs atl_cons_syn {cons_busy}
dict set pwr_outputs atl_sc_syn {pwr_core_busy pwr_core_live}

# Nets between two units whose ends share the period unevenly. The sender's output takes the
# given share and every receiver's input the rest of the period, so the two ends of a net add
# up to the period by construction. The end that gives up time is the one with a few gates
# or a wire behind the port.
set split_inputs [dict create]
set split_outputs [dict create]
proc split_net {sender port output_share receivers} {
  dict lappend ::split_outputs $sender $port $output_share
  foreach {receiver receiver_port} $receivers {
    dict lappend ::split_inputs $receiver $receiver_port [expr {1.0 - $output_share}]
  }
}

# Check state of the CRC unit, a few gates from its flops, into the SC step and final request
split_net atl_crc_syn ctl_check_idle 0.75 {atl_sc_syn crc_check_idle}
# Step valid, decoded from the SC state and the CRC unit's settled flag, which fans out to every
# sort key of the path manager
split_net atl_sc_syn leaf_valid 0.53 {atl_path_syn leaf_valid}
# Step costs, the node datapath flops masked by the live slots, into the path manager's
# minimum tree
split_net atl_sc_syn leaf_cost 0.75 {atl_path_syn leaf_cost}
# Payload size of the scheduler's job register, wired through the SC controller into the CRC
# unit's window select (the SC controller takes dec_a at the flop share)
split_net atl_sc_syn crc_a 0.70 {atl_crc_syn ctl_a}
# RNTI list selected in the scheduler and wired through the SC controller to the CRC unit.
# The wire through the SC controller takes 18% of the period.
split_net atl_sched_syn dec_rnti 0.55 {atl_sc_syn dec_rnti}
split_net atl_sc_syn crc_rnti 0.37 {atl_crc_syn ctl_rnti}
# Path enables of the power unit, from the reset and the SC controller's live set through a
# few gates, then wired through the SC controller to its own and the partial-sum clock gates.
# The live set and busy flag are gates behind SC flops and path flops. The power unit takes 20%
# of the period from the reset port, where 15% left it 38.4 ps short at WC with its port
# buffers, the wire through the SC controller 18% and the partial sums' gates the last 22%.
split_net atl_sc_syn pwr_core_busy 0.65 {atl_pwr_syn core_busy}
split_net atl_sc_syn pwr_core_live 0.65 {atl_pwr_syn core_live}
split_net atl_pwr_syn path_en 0.40 {atl_sc_syn pwr_path_en}
split_net atl_sc_syn ps_path_en 0.22 {atl_psum_syn ps_path_en}
# Partial-sum read and commit strobes and the construction read enable, from the SC read
# pipeline and the construction data, into the partial-sum and construction read registers
split_net atl_sc_syn ps_rd_en 0.40 {atl_psum_syn ps_rd_en}
# The commit strobe decodes the node class word of the construction read register. At 45%
# outside the SC controller its SC end missed WC setup by 14.7 ps after global routing, while
# the partial-sum end had +50.6 ps at 55% in its layout, so the split moves 2% of the period
# toward the SC end. This moves an even split toward the side with slack, and the two ends
# still add up to the period.
split_net atl_sc_syn ps_commit 0.43 {atl_psum_syn ps_commit}
split_net atl_sc_syn cons_frozen_en 0.35 {atl_cons_syn rd_frozen_en}
# Partial-sum read stage and chunk, a decrement and a select of SC flops
split_net atl_sc_syn ps_rd_stage 0.65 {atl_psum_syn ps_rd_stage}
split_net atl_sc_syn ps_rd_chunk 0.65 {atl_psum_syn ps_rd_chunk}
# Decoder idle, a compare of the SC state, into the scheduler's start
split_net atl_sc_syn dec_ready 0.75 {atl_sched_syn dec_ready}
# Status pop, decoded from the APB access, into the status FIFO's read pointer
split_net atl_regs_syn stat_pop 0.35 {atl_out_syn stat_pop}
# Slot start, the pending start flops masked by the scheduler's busy flags, into the scheduler
# and the LLR store
split_net atl_regs_syn slot_start 0.70 {atl_sched_syn slot_start atl_llrbuf_syn slot_start}
# Enable of the rate recovery output registers, a compare of the SC read pipeline that fans
# out to the hold muxes of every channel register
split_net atl_sc_syn chan_en 0.40 {atl_rrec_syn chan_en atl_rrec_core_syn chan_en}
# Result writer ready, a compare of the queue flags, into the enables of the scheduler's record
# registers, which also takes the hold buffers of its input
split_net atl_out_syn res_ready 0.45 {atl_sched_syn res_ready}
# Busy flags of the units, compares of their state flops, into the scheduler's drain flag and
# the power unit
split_net atl_out_syn res_idle 0.75 {atl_sched_syn res_idle atl_pwr_syn res_idle}
split_net atl_cons_syn cons_busy 0.75 {atl_sched_syn job_cons_busy atl_pwr_syn cons_busy}
split_net atl_rrec_syn rrec_busy 0.75 {atl_sched_syn job_rrec_busy atl_pwr_syn rrec_busy}
split_net atl_rrec_core_syn rrec_busy 0.75 {atl_sched_syn job_rrec_busy atl_pwr_syn rrec_busy}
# Clock enables of the power unit into the clock gates of atl_top, a wire away. The 15% covers
# the wire, the gate's setup and the insertion delay of the unit's tree below the gate, by which
# the gate's clock runs ahead of the unit's registers. The enables keep the skew allowance in
# their minimum delay, so the power unit needs the rest of the period for the hold buffers
# behind the busy flags that it joins.
foreach port {llrbuf_en sched_en rrec_en cons_en core_en out_en} {
  split_net atl_pwr_syn $port 0.15 {}
}

# PATH MANAGER
# Start and list size from SC control flops, the frozen flag from its node pipeline. The
# step valid is decoded from the SC state and the costs and hard bits are masked by live.
dict set flop_inputs atl_path_syn {leaf_start leaf_lsize leaf_frozen}
# Captured by the CRC check and winner registers
dict set flop_outputs atl_path_syn {metric_pm metric_offset}

# SC CONTROLLER
# Scheduler job registers, the output registers of rate recovery and of the construction
# reads, and the result flops of the path manager and the CRC unit. The scheduler selects the
# RNTI list and early-termination flag and decodes start and abort, the power unit gates the
# path enables, and the CRC check-idle flag and partial sum reads are logic.
dict set flop_inputs atl_sc_syn {
  dec_n_log2 dec_a dec_k dec_lsize dec_chan_half dec_cons_entry dec_rnti_mask
  chan_data_a chan_data_b
  cons_frozen_data cons_node_data
  surv_valid surv_info surv_live surv_parent surv_bits
  crc_ready crc_fail_all crc_final_valid crc_found crc_rnti_idx crc_payload crc_metric
  crc_esc_valid crc_esc_metric
}
dict set flop_outputs atl_sc_syn {}

# CRC UNIT
# Start, commit count and bits from SC flops, survivor maps and metrics from path flops, the
# interleaver entry from the construction read register. The parameters come through the SC
# controller from the scheduler, and the commit strobe and final request are SC logic.
dict set flop_inputs atl_crc_syn {
  ctl_start ctl_commit_count ctl_commit_bits
  surv_valid surv_info surv_live surv_parent surv_bits
  metric_live metric_pm metric_offset
  pi_data
}
dict set flop_outputs atl_crc_syn {}

# PARTIAL SUMS
# Start and live slots from SC flops, maps from path flops. The commit and read controls are
# SC logic.
dict set flop_inputs atl_psum_syn {
  ps_start ps_live
  surv_valid surv_info surv_live surv_parent surv_bits
}
# Captured by the SC read pipeline
dict set flop_outputs atl_psum_syn {ps_rd_bits}

# CODE CONSTRUCTION
# Job register of the scheduler, the CRC interleaver fetch flops and the invalidate flop of the
# power unit. The SC read entry comes through the SC controller from the scheduler.
dict set flop_inputs atl_cons_syn {job rd_pi_en rd_pi_addr invalidate}
dict set flop_outputs atl_cons_syn {}

# RATE RECOVERY
# Job register, slot contexts, LLR read valid and written map. The LLR read data is a select
# of the store macros.
dict set flop_inputs atl_rrec_syn {job slot_ctx llr_rvalid llr_written}
dict set flop_outputs atl_rrec_syn {}

# RATE RECOVERY CORE AND TILE DEINTERLEAVER
# The two runs of the rate recovery take the ports of atl_rrec_syn at its budgets. The tile
# rows, done flag and store request and address are tile flops, and the job's E, first word
# and the tile start are core flops. E meets the tile's E register through its hold mux alone. The start reaches the
# tile's phase logic and the enable of its E and search registers, so the core end keeps the
# logic share.
dict set flop_inputs atl_rrec_core_syn {
  job slot_ctx llr_rvalid llr_written
  row_valid row_llr row_pos row_count tile_done tile_req tile_addr
}
dict set flop_outputs atl_rrec_core_syn {job_e}
dict set flop_inputs atl_rrec_tile_syn {start e word_base read_valid}
dict set flop_outputs atl_rrec_tile_syn {}

# POWER UNIT
# Escalation fields and thresholds from the scheduler's decode registers, and the policy bit and
# the waiting-start flag of the registers. The stopped flag, hold and cache invalidate leave from
# power unit flops.
dict set flop_inputs atl_pwr_syn {
  esc_ss_lsize esc_starts_at_2 esc_dec_lsize esc_dec_al esc_esc_enable esc_esc_valid
  esc_esc_metric esc_esc_threshold esc_esc_threshold_l4 policy_deny start_waiting
}
dict set flop_outputs atl_pwr_syn {}

# SLOT SCHEDULER
# Slot contexts, unit ready and done flags and entry, SC result, power hold and LLR written map
dict set flop_inputs atl_sched_syn {
  slot_ctx
  job_rrec_ready job_rrec_done job_rrec_llr_missing job_cons_ready job_cons_done job_cons_entry
  dec_done dec_result
  pwr_hold
  llr_written
}
# Abort into the SC abort register, records into the write queues of the result writer
dict set flop_outputs atl_sched_syn {dec_abort res_addr res_payload res_tail}

# REGISTERS
# Slot status and events from scheduler, LLR store and result writer flops, the status queue
# level and head register, and the power unit's stopped flop. The status empty flag is logic
# in the result writer.
dict set flop_inputs atl_regs_syn {
  stopped
  slot_ctx_busy slot_half_sealed slot_release_valid slot_release_ctx
  evt_stream_err evt_desc_err evt_invalid evt_llr_missing evt_budget evt_slot_done
  evt_escalated evt_dci_found evt_result_err evt_fifo_overflow
  stat_level stat_data
}
dict set flop_outputs atl_regs_syn {}

# RESULT WRITER
# Record registers of the scheduler
dict set flop_inputs atl_out_syn {res_valid res_addr res_payload res_tail}
dict set flop_outputs atl_out_syn {}

# LLR STORE
# Slot release from the scheduler, read requests from rate recovery, hold from the power unit
dict set flop_inputs atl_llrbuf_syn {
  slot_release_valid slot_release_half
  rd_req rd_half rd_addr
  hold
}
dict set flop_outputs atl_llrbuf_syn {}

if {[info exists ::env(DESIGN_NAME)]} {
  set design $::env(DESIGN_NAME)
} else {
  set design [current_design]
}

# A listed name that matches no port of its direction is an error, not a quiet logic share
proc ports_of {patterns direction} {
  set found {}
  foreach pattern $patterns {
    set matched 0
    foreach port [get_ports -quiet $pattern] {
      if {[get_property $port direction] eq $direction} {
        lappend found $port
        set matched 1
      }
    }
    if {!$matched} { error "constraint.sdc: no $direction port $pattern" }
  }
  return $found
}

# REFERENCE REGISTER
# The first flop by instance name of those that capture a data input with no register
# between. Synthesis gives these names and resizing keeps them, and write_sdc carries the
# chosen pin into every later stage. The SRAM and register-file macros are registers to
# OpenSTA and are skipped, because their clock pins do not stand for a flop.
proc reference_clock_pin {inputs} {
  set flops [dict create]
  foreach pin [all_registers -edge_triggered -clock_pins] {
    set cell [get_cells -of_objects $pin]
    if {![get_property $cell is_memory]} {
      dict set flops [get_full_name $cell] $pin
    }
  }
  set names {}
  foreach cell [get_fanout -from $inputs -endpoints_only -only_cells -flat] {
    set name [get_full_name $cell]
    if {[dict exists $flops $name]} { lappend names $name }
  }
  if {[llength $names] == 0} { error "constraint.sdc: no flop captures a data input" }
  return [dict get $flops [lindex [lsort $names] 0]]
}

set data_inputs [all_inputs -no_clocks]
set reference_inputs {}
foreach port $data_inputs {
  if {[get_full_name $port] ni {rst_n qreq_n}} { lappend reference_inputs $port }
}
set reference_pin [reference_clock_pin $reference_inputs]
puts "constraint.sdc: reference register clock pin [get_full_name $reference_pin]"

proc port_delay {command share ports} {
  $command -max [expr {$::clock_period * $share + $::skew_allowance}] \
    -clock clk -reference_pin $::reference_pin $ports
}

# PORT DELAYS
if {$design eq "atl_top"} {
  set default_share $top_share
} else {
  set default_share $logic_share
}
port_delay set_input_delay $default_share $data_inputs
set_input_delay -min [expr {$clock_period * $input_min_share - $skew_allowance}] \
  -clock clk -reference_pin $reference_pin $data_inputs
port_delay set_output_delay $default_share [all_outputs]

if {[dict exists $top_ports $design]} {
  foreach pattern [dict get $top_ports $design] {
    set ports [get_ports -quiet $pattern]
    if {[llength $ports] == 0} { error "constraint.sdc: no port $pattern" }
    foreach port $ports {
      if {[get_property $port direction] eq "input"} {
        port_delay set_input_delay $top_share $port
      } else {
        port_delay set_output_delay $top_share $port
      }
    }
  }
}
if {[dict exists $flop_inputs $design]} {
  set ports [ports_of [dict get $flop_inputs $design] input]
  if {[llength $ports] > 0} {
    port_delay set_input_delay $flop_share $ports
  }
}
if {[dict exists $flop_outputs $design]} {
  set ports [ports_of [dict get $flop_outputs $design] output]
  if {[llength $ports] > 0} {
    port_delay set_output_delay $flop_share $ports
  }
}
if {[dict exists $split_inputs $design]} {
  foreach {pattern share} [dict get $split_inputs $design] {
    port_delay set_input_delay $share [ports_of $pattern input]
  }
}
if {[dict exists $split_outputs $design]} {
  foreach {pattern share} [dict get $split_outputs $design] {
    port_delay set_output_delay $share [ports_of $pattern output]
  }
}

# MINIMUM OUTPUT DELAYS
# Hold of a net between two laid-out units is checked once, at the receiving input, which
# launches early by the allowance with only the flop share of clock to output. An output to
# another laid-out unit therefore asks only for the clock to output that the receiver
# assumes. A path from an input straight to such an output is not hold checked here, because
# both ends refer to one pin and the receiver's check covers the whole net. Outputs of the
# block and outputs to the power unit keep the allowance.
set kept_names {}
if {[dict exists $top_ports $design]} {
  foreach port [get_ports [dict get $top_ports $design]] {
    if {[get_property $port direction] eq "output"} { lappend kept_names [get_full_name $port] }
  }
}
if {[dict exists $pwr_outputs $design]} {
  foreach port [ports_of [dict get $pwr_outputs $design] output] {
    lappend kept_names [get_full_name $port]
  }
}
set kept_outputs {}
set unit_outputs {}
foreach port [all_outputs] {
  if {$design eq "atl_top" || [get_full_name $port] in $kept_names} {
    lappend kept_outputs $port
  } else {
    lappend unit_outputs $port
  }
}
if {[llength $kept_outputs] > 0} {
  set_output_delay -min [expr {$clock_period * $output_min_share - $skew_allowance}] \
    -clock clk -reference_pin $reference_pin $kept_outputs
}
if {[llength $unit_outputs] > 0} {
  set_output_delay -min [expr {$clock_uncertainty - $clock_period * $input_min_share}] \
    -clock clk -reference_pin $reference_pin $unit_outputs
  set_false_path -hold -from $data_inputs -to $unit_outputs
}

# The Q-channel request is asynchronous and enters through a two-flop synchronizer.
if {[llength [get_ports -quiet qreq_n]] > 0} {
  set_false_path -from [get_ports qreq_n]
}

# QACTIVE is asynchronous to the power controller, which synchronizes it. Its paths from psel
# and s_axis_tvalid only wake a controller that has stopped the clock.
if {[llength [get_ports -quiet qactive]] > 0} {
  set_false_path -from [get_ports {psel s_axis_tvalid}] -to [get_ports qactive]
}

# PORT DRIVE AND LOAD
# A unit's inputs are driven by a cell of its neighbour and its outputs load the neighbour's
# pins and the wire between the units, as in the assembled block. Every data input is driven
# by a BUFx2, the platform's own driver for mapping, and every output carries two flop D pins
# and 50 um of signal wire at the platform's wire capacitance. The same drive and load stand
# at the ports of the block. Both are set for the maximum delays only. The minimum input delay
# already counts the driving flop's fast clock to output, and an ideal driver and an unloaded
# output give the earliest arrivals, so the hold checks keep their harder case.
set port_driver BUFx2_ASAP7_75t_R
set port_load_pins 2
set port_pin_cap 0.525 ;# fF, D pin of DFFHQNx1 at the slow corner
set port_wire_length 50.0 ;# um
set port_wire_cap 0.173 ;# fF per um
set port_load [expr {$port_load_pins * $port_pin_cap + $port_wire_length * $port_wire_cap}]
set_driving_cell -max -lib_cell $port_driver -pin Y $data_inputs
set_load -max $port_load [all_outputs]
