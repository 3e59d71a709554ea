read_slang -f rtl/atl.f --top atl_top
hierarchy -check -top atl_top
proc
opt_clean

# The clock-gate wrapper's latch is the only one intended
select -list t:$dlatch t:$adlatch %u t:$dlatchsr %u
select -assert-none t:$dlatch t:$adlatch %u t:$dlatchsr %u a:src=rtl/lib/atl_clkgate.sv* %d

check -assert -noinit
