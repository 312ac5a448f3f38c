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

set data_inputs [all_inputs -no_clocks]

set_input_delay -clock clk -max $io_max $data_inputs
set_input_delay -clock clk -min $io_min $data_inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $io_min [all_outputs]

# RESET
# The reset is expected from a reset synchronizer placed next to the block, so
# its input delay is 10% of the period and not the 30% of a data input. The
# rest of the period is left for the buffer tree that placement builds on this
# net, which reaches every control register. The reset also gates the ready
# outputs, so it stays timed and is not made a false path.
set_input_delay -clock clk -max [expr {0.10 * $clk_period}] [get_ports rst_n]
set_input_delay -clock clk -min $io_min [get_ports rst_n]
