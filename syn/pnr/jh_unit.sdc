# Times are in picoseconds and capacitances in femtofarads, the units of the
# ASAP7 Liberty files.

# CLOCK
set clock_period 3000
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 60 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# PORT BUDGETS
# Every port of a unit is driven or captured by a register at the top, so
# each takes the top's budget: a fifth of the cycle outside the unit at the
# latest and 40 ps at the earliest. The negative minimum output delay is the
# hold time of the receiving register.
set input_delay_max [expr {0.2 * $clock_period}]
set input_delay_min 40
set output_delay_max [expr {0.2 * $clock_period}]
set output_delay_min -20

set clock_port [get_ports clk]
set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clock_port]

# The resets of a unit leave the top's reset synchronizers on a clock edge,
# so they are timed as data, and their recovery and removal checks count.
# Both edges of the datapath reset leave a register: DATAPATH_RESET enters
# its synchronizer as a synchronous request rather than as the clear. Clear
# arcs stay untimed, so every capture on the system reset of a signal from
# the datapath side is qualified by dp_hold, which is formed from registers
# and is high from the cycle before the datapath reset falls until it rises.
set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

# PORT LOADS
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]
