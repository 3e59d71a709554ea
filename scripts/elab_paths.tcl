# PORT COUNTS
set input_count 26
set output_count 30
set registered_count 18  ;# the other outputs are tied

# CUTS
# The macros are cuts because every output arc in their Liberty views is rising_edge from the
# read clock. The asynchronous controls of a flop still reach its output, and latches (the
# clock gates' own) are transparent, so a gated clock used as data would be found.
set sync_types {$dff $dffe $sdff $sdffe $sdffce
    fakeram_256x128 fakeram7_128x64 fakeregfile_64x64 fakeregfile_128x64}
set async_types {$adff $adffe $aldff $aldffe $dffsr $dffsre}
set cone "%ci*:-[join $sync_types ,]:-[join $async_types ,]\[CLK,D,EN\]"

proc objects {args} {
    set text [yosys tee -q -s result.string select -list {*}$args]
    return [lsearch -all -inline -not [split $text "\n"] {}]
}

set registers {}
foreach type [concat $sync_types $async_types] {
    lappend registers atl_top/t:$type
    if {[llength $registers] > 1} { lappend registers %u }
}
yosys select -set registers {*}$registers

# DESIGN GUARDS
yosys select -assert-count $input_count atl_top/i:*
yosys select -assert-count $output_count atl_top/o:*
yosys select -assert-count [expr {$input_count + $output_count}] atl_top/x:*

# A cell type without known port directions would stop the search silently, and a memory
# written without a clock would pass data straight to its read ports.
yosys select -assert-none {*}{atl_top/t:* atl_top/t:$* %d atl_top/t:fake* %d}
yosys select -assert-none {*}{atl_top/t:$memwr_v2 r:CLK_ENABLE=0 %i}

# ALLOWED PATHS
# QACTIVE is asynchronous to the power controller, which synchronizes it, and these paths wake
# a clock stopped in Q_STOPPED.
set allowed_paths {
    {psel -> qactive}
    {s_axis_tvalid -> qactive}
}

# CONE OF EACH OUTPUT
set paths {}
set allowed_found {}
set registered 0
foreach output [objects atl_top/o:*] {
    yosys select -set cone $output $cone
    foreach input [objects @cone atl_top/i:* %i] {
        set path "[file tail $input] -> [file tail $output]"
        if {[lsearch -exact $allowed_paths $path] >= 0} {
            lappend allowed_found $path
        } else {
            lappend paths $path
        }
    }

    yosys select -set front @cone %ci1 @cone %d atl_top/t:* %i
    set stops [objects @front @registers %d]
    if {[llength $stops]} {
        error "cone of [file tail $output] stops at cells that are not registers: $stops"
    }
    if {[llength [objects @front @cone %u @registers %i]]} {
        incr registered
    }
}

if {[llength $paths]} {
    error "[llength $paths] input to output paths:\n[join $paths \n]"
}
if {[lsort $allowed_found] ne [lsort $allowed_paths]} {
    error "allowed paths [join $allowed_paths {, }] expected, found [join $allowed_found {, }]"
}
if {$registered != $registered_count} {
    error "$registered outputs come from registers, $registered_count expected"
}
puts "elab: $output_count outputs, $registered from registers, input to output paths\
    [join $allowed_paths {, }] only"
