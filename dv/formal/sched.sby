[tasks]
safe
safe_two
live
live_uci
reach

[options]
safe: mode bmc
safe: depth 17
safe_two: mode bmc
safe_two: depth 19
live: mode bmc
live: depth 21
live_uci: mode bmc
live_uci: depth 21
reach: mode cover
reach: depth 24
reach: vcd off
timeout 1200

[engines]
smtbmc bitwuzla

[script]
safe: read_slang --top atl_formal_sched -G TableCountMax=4 -G UciCountMax=2 -G Fair=0 -f atl_formal_sched.f
live: read_slang --top atl_formal_sched -G TableCountMax=1 -G UciCountMax=1 -G Fair=1 -G StallMax=0 -G GapCyclesMax=14 -f atl_formal_sched.f
live_uci: read_slang --top atl_formal_sched -G TableCountMax=0 -G UciCountMax=2 -G Fair=1 -G StallMax=0 -G GapCyclesMax=10 -f atl_formal_sched.f
safe_two: read_slang --top atl_formal_sched -G TableCountMax=2 -G UciCountMax=1 -G Fair=0 -f atl_formal_sched.f
reach: read_slang --top atl_formal_sched -G TableCountMax=2 -G UciCountMax=1 -G Fair=1 -G StallMax=0 -G GapCyclesMax=14 -f atl_formal_sched.f
prep -top atl_formal_sched

[files]
atl_formal_sched.f
../../rtl/pkg/atl_pkg.sv
../../rtl/if/atl_slot_if.sv
../../rtl/if/atl_axi_rd_if.sv
../../rtl/if/atl_job_if.sv
../../rtl/if/atl_dec_if.sv
../../rtl/if/atl_res_if.sv
../../rtl/if/atl_evt_if.sv
../../rtl/if/atl_esc_if.sv
../../rtl/if/atl_pwr_if.sv
../../rtl/if/atl_llr_rd_if.sv
../../rtl/lib/atl_fakeram7_128x64.sv
../../rtl/lib/atl_ram_1p.sv
../../rtl/sched/atl_sched_pkg.sv
../../rtl/sched/atl_sched_fetch.sv
../../rtl/sched/atl_sched_table.sv
../../rtl/sched/atl_sched_report.sv
../../rtl/sched/atl_sched_dec.sv
../../rtl/sched/atl_sched_pbch.sv
../../rtl/sched/atl_sched_uci.sv
../../rtl/sched/atl_sched_dispatch.sv
../../rtl/sched/atl_sched_prep.sv
../../rtl/sched/atl_sched.sv
atl_formal_sched.sv
