# Unit layout timing constraints

# Clock
# Times are in picoseconds, the unit of the ASAP7 cell libraries.
set clock_period 3125
set clock_port [get_ports clk_i]
create_clock -name clk_i -period $clock_period $clock_port

# Input delays
# Every unit input is given the budget of the block's own ports, a fifth of the period for the
# logic and wiring outside the unit. The earliest arrival is taken as a neighbouring register's
# clock-to-output time with its local wiring, so the hold check does not assume a zero delay.
# The reset port is driven by the block's reset synchronizer, a register, so it takes the same
# delays, and the recovery and removal checks at the unit's flops are timed from it.
# The reduced top holds that synchronizer, so there the port reaches only its two flops. Timing
# them from a register is stricter than the block constraints, which leave that path untimed.
set input_max [expr {0.2 * $clock_period}]
set input_min 60
set inputs [lsearch -inline -all -not -exact [all_inputs] $clock_port]
set_input_delay -clock clk_i -max $input_max $inputs
set_input_delay -clock clk_i -min $input_min $inputs

# Output delays
# The receiving unit is given a fifth of the period. Its registers hold for up to 20 ps after
# the edge, which is the minimum output delay of -20 ps.
set output_max [expr {0.2 * $clock_period}]
set output_min -20
set_output_delay -clock clk_i -max $output_max [all_outputs]
set_output_delay -clock clk_i -min $output_min [all_outputs]

# Port loads
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2.0 [all_outputs]
