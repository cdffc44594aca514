# Times are in picoseconds and capacitances in femtofarads, the units of the
# ASAP7 Liberty files.

# CLOCK
set clock_period 3000
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 60 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# PORT BUDGETS
# The neighbouring blocks are taken to launch and capture every synchronous
# port with a register and to use a fifth of the cycle outside this block at
# the latest and 40 ps at the earliest. The negative minimum output delay is
# the hold time of the receiving register.
set input_delay_max [expr {0.2 * $clock_period}]
set input_delay_min 40
set output_delay_max [expr {0.2 * $clock_period}]
set output_delay_min -20

set clock_port [get_ports clk]
set reset_port [get_ports rst_n]
set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clock_port]
set data_inputs [lsearch -inline -all -not -exact $data_inputs $reset_port]

set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

# RESET
# rst_n is asserted asynchronously and reaches only the clear pins of the two
# reset synchronizers, which release it two clock edges later. Its own path
# is cut, so only the synchronized resets are timed. DATAPATH_RESET clears
# the datapath synchronizer on a clock edge as a synchronous request, so both
# edges of the datapath reset leave a register and need no exception. Clear
# arcs are not timed, so every system-side capture of a datapath signal is
# qualified by the hold bit (dp_hold, the OR of the CTRL bit and a copy of
# the synchronizer's last stage, both registers) instead of relying on when
# the clear arrives.
set_input_delay -max $input_delay_max -clock clk $reset_port
set_input_delay -min $input_delay_min -clock clk $reset_port
set_false_path -from $reset_port

# PORT LOADS
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]
