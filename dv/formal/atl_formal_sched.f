-U SYNTHESIS
atl_pkg.sv
atl_slot_if.sv
atl_axi_rd_if.sv
atl_job_if.sv
atl_dec_if.sv
atl_res_if.sv
atl_evt_if.sv
atl_esc_if.sv
atl_pwr_if.sv
atl_llr_rd_if.sv
atl_fakeram7_128x64.sv
atl_ram_1p.sv
atl_sched_pkg.sv
atl_sched_fetch.sv
atl_sched_table.sv
atl_sched_report.sv
atl_sched_dec.sv
atl_sched_pbch.sv
atl_sched_uci.sv
atl_sched_dispatch.sv
atl_sched_prep.sv
atl_sched.sv
atl_formal_sched.sv
