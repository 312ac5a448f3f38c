# PIN ACCESS OF THE REGISTER FILES
# The macro's M4 pins are barely wider than a via landing, and its supply
# rails end 0.024 um behind them. Where an M5 track ran over a pin, the router
# dropped the via inside the pin, its M4 landing reached the rails, and the
# route left spacing faults and shorts along whole pin edges. An M5
# obstruction over the pin strip, inside the macro, moves those vias just
# outside it.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set m5 [[ord::get_db_tech] findLayer M5]
set strip [expr {round(0.06 * $dbu)}]

set count 0
foreach inst [find_macros] {
    set box [$inst getBBox]
    # Mirrored in x, the pins are on the right edge.
    if {[$inst getOrient] in {MY R180}} {
        set x1 [expr {[$box xMax] - $strip}]
        set x2 [$box xMax]
    } else {
        set x1 [$box xMin]
        set x2 [expr {[$box xMin] + $strip}]
    }
    odb::dbObstruction_create $block $m5 $x1 [$box yMin] $x2 [$box yMax]
    incr count
}
puts "macro_pin_access: M5 obstructions on the pin edges of $count macros"
