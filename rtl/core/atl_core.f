rtl/pkg/atl_pkg.sv
rtl/pkg/atl_tables_pkg.sv
rtl/if/atl_dec_if.sv
rtl/if/atl_chan_rd_if.sv
rtl/if/atl_cons_rd_if.sv
rtl/if/atl_pwr_if.sv
rtl/if/atl_leaf_if.sv
rtl/if/atl_surv_if.sv
rtl/if/atl_metric_if.sv
rtl/if/atl_crc_ctl_if.sv
rtl/if/atl_psum_if.sv
rtl/lib/atl_clkgate.sv
rtl/sc/atl_sc_pe.sv
rtl/sc/atl_sc_mem.sv
rtl/sc/atl_sc_node.sv
rtl/sc/atl_sc.sv
rtl/psum/atl_psum.sv
rtl/path/atl_path_sort.sv
rtl/path/atl_path.sv
rtl/crc/atl_crc.sv
rtl/core/atl_core.sv
