-U SYNTHESIS
atl_pkg.sv
atl_tables_pkg.sv
atl_res_if.sv
atl_axi_wr_if.sv
atl_stat_if.sv
atl_evt_if.sv
atl_pwr_if.sv
atl_fifo.sv
atl_load_reg.sv
atl_out_pbch.sv
atl_out.sv
atl_out_chk_pkg.sv
atl_formal_out.sv
