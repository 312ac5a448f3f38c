# CLOCK
# The ASAP7 libraries count time in picoseconds.
set clk_period 3125

create_clock -name clk -period $clk_period [get_ports clk]

# PORT DELAYS
# Every port is taken to face a register of the same clock outside the block.
# That register's clock-to-output or setup time and the wire to it use at most
# 30% of the period (maximum) and at least 5% (minimum).
set io_max [expr {0.30 * $clk_period}]
set io_min [expr {0.05 * $clk_period}]

# The reset is expected from a reset synchronizer placed next to the block, so
# its input delay is 10% of the period and not the 30% of a data input. The
# rest of the period is left for the buffer tree that placement builds on this
# net, which reaches every control register. The reset also gates the ready
# outputs, so it stays timed and is not made a false path.
set reset_max [expr {0.10 * $clk_period}]

set data_inputs [all_inputs -no_clocks]

set_input_delay -clock clk -max $io_max $data_inputs
set_input_delay -clock clk -min $io_min $data_inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $io_min [all_outputs]
set_input_delay -clock clk -max $reset_max [get_ports rst_n]

# CLOCK INSERTION DELAY
# The register outside that faces a port is clocked from the same tree as the
# registers inside, so its clock arrives with about the same insertion delay.
# The delays above count from the ideal edge at the clock port. After the
# clock tree they would compare an outside register clocked at 0 ps with
# inside registers clocked 0.45 to 1 ns later, and hold repair would pad every
# input path with that whole insertion delay. The same figures are therefore
# given again from the clock's arrival at one register of the design (the
# reference pin), which stands for the outside register. Before the clock tree
# the two sets are equal. Where the reference pin is not taken, as in
# synthesis, which has no clock tree, the ideal delays above stay.
#
# The reference is a flip-flop. The clock tree reaches the register-file
# macros some 500 ps ahead of the flip-flops in the history cache, and a macro
# as the reference left that skew to hold repair on every input.
set registers {}
foreach pin [all_registers -clock_pins] {
    set library_cell [get_lib_cells -of_objects [get_cells -of_objects $pin]]
    if {![get_property $library_cell is_memory]} {
        lappend registers [get_full_name $pin]
    }
}
if {[llength $registers] > 0} {
    set reference [get_pins [lindex [lsort $registers] 0]]

    set_input_delay -clock clk -max $io_max -reference_pin $reference $data_inputs
    set_input_delay -clock clk -min $io_min -reference_pin $reference $data_inputs
    set_output_delay -clock clk -max $io_max -reference_pin $reference [all_outputs]
    set_output_delay -clock clk -min $io_min -reference_pin $reference [all_outputs]
    set_input_delay -clock clk -max $reset_max -reference_pin $reference [get_ports rst_n]
}
