dv/tb/atl_tb_pkg.sv
dv/tb/atl_tb_apb.sv
dv/tb/atl_tb_axis.sv
dv/tb/atl_tb_mem.sv
dv/tb/atl_tb_sb.sv
dv/tb/atl_tb_qch.sv
dv/tb/atl_tb_axi_chk.sv
dv/tb/atl_tb_port_chk.sv
dv/tb/atl_tb.sv
