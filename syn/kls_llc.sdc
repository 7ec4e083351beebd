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
# The reset input reaches only the flops of the reset synchronizer, which take it asynchronously and
# may go metastable on its release, so its paths are not timed.
set_false_path -from [get_ports rst_ni]

# Reset tree
# The synchronized release must reach every flop of a slice in the same cycle, so recovery and
# removal are timed at every asynchronous pin. The tree is buffered at placement, so its nets are
# ideal until then.
set reset_nets [concat [get_nets u_llc.rst_sync_n] [get_nets {u_llc.g_slice[*].u_slice/rst_ni}]]
set_ideal_network $reset_nets
