# Cache timing constraints

# Clock
# Times are in picoseconds, the unit of the ASAP7 cell libraries.
set clock_period 3125
set clock_port [get_ports clk_i]
create_clock -name clk_i -period $clock_period $clock_port

# Ports
# The slice channels meet registered logic on both sides of the block, so a fifth of the period is
# kept for the wiring outside and the hold check assumes nothing.
set io_max [expr {0.2 * $clock_period}]
set io_min 0
set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clock_port]
set_input_delay -clock clk_i -max $io_max $data_inputs
set_input_delay -clock clk_i -min $io_min $data_inputs
set_output_delay -clock clk_i -max $io_max [all_outputs]
set_output_delay -clock clk_i -min $io_min [all_outputs]

# Reset
# The reset tree is unbuffered before placement, so only data pins are timed there: the reset input
# and the recovery and removal checks of asynchronous pins are excluded.
set_false_path -from [get_ports rst_ni]
set_false_path -to [all_registers -async_pins]
