read_slang -f rtl/atl.f --top atl_top
hierarchy -check -top atl_top
proc
opt_clean

# The clock-gate wrapper's latch is the only one intended
select -list t:$dlatch t:$adlatch %u t:$dlatchsr %u
select -assert-none t:$dlatch t:$adlatch %u t:$dlatchsr %u a:src=rtl/lib/atl_clkgate.sv* %d

check -assert -noinit

# No output may have a path from an input port that passes no register or macro. The input
# cone of each output is searched back to its registers, and each input port found is listed.
tcl scripts/elab_paths.tcl
