rtl/lib/atl_fifo_chk.sv
rtl/lib/atl_fifo_bind.sv
rtl/lib/atl_ram_1p_chk.sv
rtl/lib/atl_ram_1p_bind.sv
rtl/regs/atl_regs_chk.sv
rtl/regs/atl_regs_bind.sv
rtl/llrbuf/atl_llrbuf_chk.sv
rtl/llrbuf/atl_llrbuf_bind.sv
rtl/sched/atl_sched_chk.sv
rtl/sched/atl_sched_bind.sv
rtl/rrec/atl_rrec_chk.sv
rtl/rrec/atl_rrec_bind.sv
rtl/rrec/atl_rrec_tile_chk.sv
rtl/rrec/atl_rrec_tile_bind.sv
rtl/cons/atl_cons_chk.sv
rtl/cons/atl_cons_bind.sv
rtl/sc/atl_sc_chk.sv
rtl/sc/atl_sc_bind.sv
rtl/psum/atl_psum_chk.sv
rtl/psum/atl_psum_bind.sv
rtl/path/atl_path_chk.sv
rtl/path/atl_path_bind.sv
rtl/crc/atl_crc_chk.sv
rtl/crc/atl_crc_bind.sv
rtl/out/atl_out_chk_pkg.sv
rtl/out/atl_out_chk.sv
rtl/out/atl_out_bind.sv
rtl/pwr/atl_pwr_chk.sv
rtl/pwr/atl_pwr_bind.sv
