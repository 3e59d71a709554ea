atl_pkg.sv
atl_dec_if.sv
atl_chan_rd_if.sv
atl_cons_rd_if.sv
atl_pwr_if.sv
atl_leaf_if.sv
atl_surv_if.sv
atl_crc_ctl_if.sv
atl_psum_if.sv
atl_clkgate.sv
atl_sc_pe.sv
atl_sc_mem.sv
atl_sc_node.sv
atl_sc.sv
atl_psum.sv
atl_cons_node.sv
atl_formal_core.sv
