`verilator_config
// Package constants describe the whole block and the software view, not only what the RTL reads
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/atl_pkg.sv"
// The decoder interface's abort request is a SystemVerilog name; the warning concerns generated C++ only
lint_off -rule SYMRSVDWORD -file "*rtl/if/atl_dec_if.sv" -match "*abort*"
