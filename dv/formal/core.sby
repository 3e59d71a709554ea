[tasks]
prove_l4_n32
prove_l2_n64
reach

[options]
prove_l4_n32: mode prove
prove_l2_n64: mode prove
reach: mode cover
reach: depth 30
timeout 1200

[engines]
prove_l4_n32: abc pdr
prove_l2_n64: abc pdr
reach: smtbmc bitwuzla

[script]
prove_l4_n32: read_slang --top atl_formal_core -G L_MAX=4 -G N_MAX=32 -f atl_formal_core.f
prove_l2_n64: read_slang --top atl_formal_core -G L_MAX=2 -G N_MAX=64 -f atl_formal_core.f
reach: read_slang --top atl_formal_core -G L_MAX=4 -G N_MAX=32 -f atl_formal_core.f
prep -top atl_formal_core

[files]
atl_formal_core.f
../../rtl/pkg/atl_pkg.sv
../../rtl/if/atl_dec_if.sv
../../rtl/if/atl_chan_rd_if.sv
../../rtl/if/atl_cons_rd_if.sv
../../rtl/if/atl_pwr_if.sv
../../rtl/if/atl_leaf_if.sv
../../rtl/if/atl_surv_if.sv
../../rtl/if/atl_crc_ctl_if.sv
../../rtl/if/atl_psum_if.sv
../../rtl/lib/atl_clkgate.sv
../../rtl/sc/atl_sc_pe.sv
../../rtl/sc/atl_sc_mem.sv
../../rtl/sc/atl_sc_node.sv
../../rtl/sc/atl_sc.sv
../../rtl/psum/atl_psum.sv
../../rtl/cons/atl_cons_node.sv
atl_formal_core.sv
