[tasks]
safe
live
live_free
reach
reach_fair

[options]
safe: mode prove
safe: depth 12
live: mode prove
live: depth 24
live_free: mode bmc
live_free: depth 30
reach: mode cover
reach: depth 40
reach_fair: mode cover
reach_fair: depth 30
timeout 1200

[engines]
smtbmc bitwuzla

[script]
safe: read_slang --top atl_formal_out -G Fair=0 -f atl_formal_out.f
live: read_slang --top atl_formal_out -G Live=1 -G Fair=1 -G StallMax=2 -f atl_formal_out.f
live_free: read_slang --top atl_formal_out -G Live=1 -G Fair=0 -f atl_formal_out.f
reach: read_slang --top atl_formal_out -G Fair=0 -f atl_formal_out.f
reach_fair: read_slang --top atl_formal_out -G Live=1 -G Fair=1 -G StallMax=2 -f atl_formal_out.f
prep -top atl_formal_out

[files]
atl_formal_out.f
../../rtl/pkg/atl_pkg.sv
../../rtl/pkg/atl_tables_pkg.sv
../../rtl/if/atl_res_if.sv
../../rtl/if/atl_axi_wr_if.sv
../../rtl/if/atl_stat_if.sv
../../rtl/if/atl_evt_if.sv
../../rtl/if/atl_pwr_if.sv
../../rtl/lib/atl_fifo.sv
../../rtl/lib/atl_load_reg.sv
../../rtl/out/atl_out_pbch.sv
../../rtl/out/atl_out.sv
../../rtl/out/atl_out_chk_pkg.sv
atl_formal_out.sv
