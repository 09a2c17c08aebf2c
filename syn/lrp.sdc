# Times are in picoseconds and loads in femtofarads, the units of the ASAP7
# cell libraries. The same file constrains the whole design and any one unit
# built alone, so ports are found by direction, not by name.

set clock_period 1876
set clock_port [get_ports i_clk]

create_clock -name i_clk -period $clock_period $clock_port

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

# port budgets
# Every port is launched or captured by a register of the neighbouring block
# on the same clock. A fifth of the period is left to the logic and wiring
# outside, and the minimum leaves room for that register's clock to output
# delay, so hold is checked against a real arrival.
set input_delay_max [expr {0.2 * $clock_period}]
set input_delay_min 40
set output_delay_max [expr {0.2 * $clock_period}]
set output_delay_min 20

set_input_delay -max $input_delay_max -clock i_clk $data_inputs
set_input_delay -min $input_delay_min -clock i_clk $data_inputs
set_output_delay -max $output_delay_max -clock i_clk $data_outputs
set_output_delay -min $output_delay_min -clock i_clk $data_outputs

# port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 $data_outputs

# exceptions
# None. The reset and the temperature code are sampled by registers on i_clk
# like any other input, so no path of the design is false or multicycle.
