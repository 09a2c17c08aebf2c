# Times are in picoseconds, the unit of the ASAP7 libraries. Ports are found
# by direction, so the file serves the whole design and each unit.

set clock_period 1876
create_clock -name i_clk -period $clock_period [get_ports i_clk]

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

# port budgets
# as in synthesis, a fifth of the period for the neighbouring block
set_input_delay -max [expr {0.2 * $clock_period}] -clock i_clk $data_inputs
set_input_delay -min 40 -clock i_clk $data_inputs
set_output_delay -max [expr {0.2 * $clock_period}] -clock i_clk $data_outputs
set_output_delay -min 20 -clock i_clk $data_outputs

# port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 $data_outputs

# reset
# In a unit laid out alone the reset is one net from the port to every register
# until placement buffers it, and its delay there would drive floorplan and
# placement repairs to no purpose. Only data pins are timed before placement,
# and time_reset.tcl removes this exception when post-placement repair and the
# clock tree begin. In the whole design the port drives one register.
set reset_port [get_ports -quiet i_rst_n]
if {[llength $reset_port] > 0} {
  set_false_path -from $reset_port
}
