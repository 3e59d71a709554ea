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

# Ports of each unit wrapper that meet a flop in the block. A port counts only when the flop
# sits in the unit on the other side of the interface with no gate between them. A flop that
# reaches the port through another unit's wiring, a RAM macro and a clock-gate enable all keep
# the logic share. The top-level ports face the SoC interconnect and keep the logic share.
set flop_inputs [dict create]
set flop_outputs [dict create]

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
# Enable of the rate recovery output registers
dict set flop_outputs atl_sc_syn {chan_en}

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

# SLOT SCHEDULER
# Slot contexts, unit done flags and entry, SC result, power hold and LLR written map
dict set flop_inputs atl_sched_syn {
  slot_ctx
  job_rrec_done job_rrec_llr_missing job_cons_done job_cons_entry
  dec_done dec_result
  pwr_hold
  llr_written
}
# Abort into the SC abort register, records into the write queues of the result writer
dict set flop_outputs atl_sched_syn {dec_abort res_addr res_payload res_tail}

# REGISTERS
# Slot status and events from scheduler, LLR store and result writer flops, and the status
# queue level. The status head and empty flag are logic in the result writer.
dict set flop_inputs atl_regs_syn {
  slot_ctx_busy slot_half_sealed slot_release_valid slot_release_ctx
  evt_stream_err evt_desc_err evt_invalid evt_llr_missing evt_budget evt_slot_done
  evt_escalated evt_dci_found evt_result_err evt_fifo_overflow
  stat_level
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
