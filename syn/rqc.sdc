# Roanoke-QCP timing constraints, shared by the top level and every unit

# Clock
# Times are in picoseconds, the unit of the ASAP7 cell libraries. The period is
# 360 MHz rounded down to a whole picosecond, so it is never looser.
set clock_period 2777
set clock_ports [get_ports -quiet {clk lane_clk*}]

# A unit that sits behind the power manager gets its lanes' gated clocks on
# lane_clk ports. They are the same clock as clk after a clock gate, so they
# join clk as extra sources of the one clock instead of making a new one.
create_clock -name clk -period $clock_period $clock_ports

# Port budget
# The far side of every port gets a quarter of the period, so a path that
# crosses a unit without a register (a ready or a stall) keeps half of it.
# Inputs change no earlier than 2% of the period after the edge, and outputs
# hold for as long, so two units side by side meet hold at their shared ports.
set input_max [expr {0.25 * $clock_period}]
set input_min [expr {0.02 * $clock_period}]
set output_max [expr {0.25 * $clock_period}]
set output_min [expr {-0.02 * $clock_period}]

set data_inputs [all_inputs -no_clocks]

set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
