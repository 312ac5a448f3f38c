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

# CLOCKS
# With more than one clock the shortest period is written.
set clock_count 0
set ideal_clocks 0
foreach clock [all_clocks] {
    incr clock_count
    set period [expr {[get_property $clock period] * $time_scale}]
    if {$clock_count == 1 || $period < $clock_period} {
        set clock_period $period
    }
    if {![get_property $clock is_propagated]} {
        incr ideal_clocks
    }
}
puts $figures "clocks $clock_count"
if {$clock_count > 0} {
    puts $figures "clock_period_ps [format %.1f $clock_period]"
}
puts $figures "ideal_clocks $ideal_clocks"

# PORT DELAYS
# The timer offers no query for the delays set on a port. The constraints it
# holds are therefore written to 6_figures.sdc and read back in a safe
# interpreter, where only the port delay commands record anything. A delay
# counts for the edges and limits it names, and only when it names a clock.
# This script is sourced inside a procedure of the flow, so the procedures
# below take their data as arguments and use no global variable.
set reader [interp create -safe]
$reader eval {
    proc get_ports {name} { return $name }
    proc get_pins {name} { return $name }
    proc get_clocks {name} { return $name }
    proc unknown {args} {}

    set port_delays {}

    proc record_port_delay {kind args} {
        global port_delays
        set edges {rise fall}
        set limits {min max}
        set clock ""
        for {set i 0} {$i < [llength $args] - 1} {incr i} {
            set word [lindex $args $i]
            switch -- $word {
                -rise - -fall {
                    set edges [string range $word 1 end]
                }
                -min - -max {
                    set limits [string range $word 1 end]
                }
                -clock {
                    set clock [lindex $args [incr i]]
                }
                -reference_pin {
                    incr i
                }
            }
        }
        if {$clock eq ""} {
            return
        }
        foreach edge $edges {
            foreach limit $limits {
                dict set port_delays $kind [lindex $args end] $limit $edge 1
            }
        }
    }

    proc set_input_delay {args} { record_port_delay input {*}$args }
    proc set_output_delay {args} { record_port_delay output {*}$args }
}

set sdc_file $::env(REPORTS_DIR)/6_figures.sdc
write_sdc -no_timestamp $sdc_file
set chan [open $sdc_file]
$reader eval [read $chan]
close $chan
set port_delays [$reader eval {set port_delays}]
interp delete $reader

proc ports_without_delay {port_delays kind ports limit} {
    set count 0
    foreach port $ports {
        foreach edge {rise fall} {
            if {![dict exists $port_delays $kind [get_name $port] $limit $edge]} {
                incr count
                break
            }
        }
    }
    return $count
}

set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
puts $figures "inputs_without_min_delay [ports_without_delay $port_delays input $inputs min]"
puts $figures "inputs_without_max_delay [ports_without_delay $port_delays input $inputs max]"
puts $figures "outputs_without_min_delay [ports_without_delay $port_delays output $outputs min]"
puts $figures "outputs_without_max_delay [ports_without_delay $port_delays output $outputs max]"

# UNCONSTRAINED ENDPOINTS
# The endpoints go to the log. A warning that is not read as a count fails
# the summary.
with_output_to_variable setup_warnings { check_setup -verbose -unconstrained_endpoints }
puts -nonewline $setup_warnings
if {[string trim $setup_warnings] eq ""} {
    set unconstrained_endpoints 0
} elseif {![regexp {There (?:is|are) ([0-9]+) unconstrained endpoint} $setup_warnings \
            -> unconstrained_endpoints]} {
    set unconstrained_endpoints unreadable
}
puts $figures "unconstrained_endpoints $unconstrained_endpoints"
close $figures
