# FIGURES AFTER ROUTE
# Runs after the final report, with the extracted parasitics read and the
# clocks propagated. Every figure goes to one line of 6_figures.txt, in
# picoseconds and microns.
set figures_file $::env(REPORTS_DIR)/6_figures.txt
set figures [open $figures_file w]

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_area [expr {[$core dx] / double($dbu) * [$core dy] / double($dbu)}]
set die [$block getDieArea]
set die_area [expr {[$die dx] / double($dbu) * [$die dy] / double($dbu)}]

# CELLS AND MACROS
# Taps, fillers and decaps count neither as cells nor in the utilization.
set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
    set master [$inst getMaster]
    set area [expr {[$master getWidth] / double($dbu) * [$master getHeight] / double($dbu)}]
    if {[$master getType] eq "BLOCK"} {
        incr macros
        set macro_area [expr {$macro_area + $area}]
    } elseif {![$master isFiller] && ![string match TAPCELL* [$master getName]]
              && ![string match DECAP* [$master getName]]
              && ![string match FILLER* [$master getName]]} {
        incr cells
        set cell_area [expr {$cell_area + $area}]
    }
}
set utilization [expr {100.0 * ($cell_area + $macro_area) / $core_area}]

# TAPS
# A row piece that holds no tap cell breaks the well-tap rule. Short pieces
# beside a macro are known to get none. The platform uses the tap cell as its
# end cap too, so a piece with end caps counts as tapped.
set taps {}
foreach inst [$block getInsts] {
    if {[string match TAPCELL* [[$inst getMaster] getName]]} {
        lassign [$inst getLocation] tap_x tap_y
        dict lappend taps $tap_y $tap_x
    }
}
set rows_without_taps 0
foreach row [$block getRows] {
    set box [$row getBBox]
    set found 0
    if {[dict exists $taps [$box yMin]]} {
        foreach tap_x [dict get $taps [$box yMin]] {
            if {$tap_x >= [$box xMin] && $tap_x < [$box xMax]} {
                set found 1
                break
            }
        }
    }
    if {!$found} {
        incr rows_without_taps
    }
}

# WIRE LENGTH AND UNROUTED NETS
# A signal net with two or more pins and no wire is unrouted.
set wire_length 0
set unrouted_nets 0
foreach net [$block getNets] {
    if {[$net getSigType] in {POWER GROUND}} {
        continue
    }
    set wire [$net getWire]
    if {$wire ne "NULL" && $wire ne ""} {
        incr wire_length [$wire getLength]
    } elseif {[llength [$net getITerms]] + [llength [$net getBTerms]] > 1} {
        incr unrouted_nets
    }
}

# HOLD BUFFERS
# Hold repair names the buffers it inserts hold<n>.
set hold_buffers 0
foreach inst [$block getInsts] {
    if {[regexp {^hold[0-9]+$} [$inst getName]]} {
        incr hold_buffers
    }
}

# DRC
# The detailed route writes one "violation type" entry per marker.
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
set drc_count 0
if {[file exists $drc_file]} {
    set chan [open $drc_file]
    foreach line [split [read $chan] "\n"] {
        if {[string match -nocase "*violation type*" $line]} {
            incr drc_count
        }
    }
    close $chan
} else {
    set drc_count missing
}

puts $figures "die_area_um2 [format %.1f $die_area]"
puts $figures "core_area_um2 [format %.1f $core_area]"
puts $figures "utilization_pct [format %.1f $utilization]"
puts $figures "cells $cells"
puts $figures "macros $macros"
puts $figures "rows_without_taps $rows_without_taps"
puts $figures "hold_buffers $hold_buffers"

# TIMING
# Slacks come in the units of the first library read, and are written in ps.
set time_scale [expr {[sta::unit_scale time] * 1e12}]
foreach corner $::env(CORNERS) {
    foreach {kind path} {setup -max hold -min} {
        set slack [worst_slack $path -corner $corner]
        puts $figures "${kind}_slack_${corner}_ps [format %.1f [expr {$slack * $time_scale}]]"
    }
}

puts $figures "drc_count $drc_count"
puts $figures "unrouted_nets $unrouted_nets"
puts $figures "wire_length_um [format %.0f [expr {$wire_length / double($dbu)}]]"
close $figures
