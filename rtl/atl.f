rtl/pkg/atl_pkg.sv
rtl/pkg/atl_tables_pkg.sv
rtl/if/atl_apb_if.sv
rtl/if/atl_axi_rd_if.sv
rtl/if/atl_axi_wr_if.sv
rtl/if/atl_axis_if.sv
rtl/if/atl_chan_rd_if.sv
rtl/if/atl_cons_rd_if.sv
rtl/if/atl_crc_ctl_if.sv
rtl/if/atl_dec_if.sv
rtl/if/atl_esc_if.sv
rtl/if/atl_evt_if.sv
rtl/if/atl_job_if.sv
rtl/if/atl_leaf_if.sv
rtl/if/atl_llr_rd_if.sv
rtl/if/atl_metric_if.sv
rtl/if/atl_psum_if.sv
rtl/if/atl_pwr_if.sv
rtl/if/atl_res_if.sv
rtl/if/atl_slot_if.sv
rtl/if/atl_stat_if.sv
rtl/if/atl_surv_if.sv
rtl/lib/atl_clkgate.sv
rtl/lib/atl_sync2.sv
rtl/lib/atl_fifo.sv
rtl/lib/atl_load_reg.sv
rtl/lib/atl_fakeram_256x128.sv
rtl/lib/atl_fakeram7_128x64.sv
rtl/lib/atl_ram_1p.sv
rtl/lib/atl_fakeregfile_64x64.sv
rtl/lib/atl_fakeregfile_128x64.sv
rtl/lib/atl_ram_1r1w.sv
rtl/regs/atl_regs.sv
rtl/llrbuf/atl_llrbuf.sv
rtl/sched/atl_sched_pkg.sv
rtl/sched/atl_sched_fetch.sv
rtl/sched/atl_sched_table.sv
rtl/sched/atl_sched_report.sv
rtl/sched/atl_sched_pbch.sv
rtl/sched/atl_sched_uci.sv
rtl/sched/atl_sched_dispatch.sv
rtl/sched/atl_sched_prep.sv
rtl/sched/atl_sched_dec.sv
rtl/sched/atl_sched.sv
rtl/rrec/atl_rrec_fill_window.sv
rtl/rrec/atl_rrec_fill_select.sv
rtl/rrec/atl_rrec_fill_store.sv
rtl/rrec/atl_rrec_fill_read.sv
rtl/rrec/atl_rrec_fill.sv
rtl/rrec/atl_rrec_tile_buffer.sv
rtl/rrec/atl_rrec_tile.sv
rtl/rrec/atl_rrec_gather.sv
rtl/rrec/atl_rrec_sum.sv
rtl/rrec/atl_rrec_core.sv
rtl/rrec/atl_rrec.sv
rtl/cons/atl_cons_node.sv
rtl/cons/atl_cons_store.sv
rtl/cons/atl_cons_pc.sv
rtl/cons/atl_cons_pi.sv
rtl/cons/atl_cons.sv
rtl/sc/atl_sc_pe.sv
rtl/sc/atl_sc_mem.sv
rtl/sc/atl_sc_node.sv
rtl/sc/atl_sc.sv
rtl/psum/atl_psum.sv
rtl/path/atl_path_sort.sv
rtl/path/atl_path.sv
rtl/crc/atl_crc.sv
rtl/core/atl_core.sv
rtl/out/atl_out_pbch.sv
rtl/out/atl_out.sv
rtl/pwr/atl_pwr.sv
rtl/top/atl_top.sv
