# CLOCK
# ASAP7 libraries are in picoseconds.
set clk_period 3000
create_clock -name clk -period $clk_period [get_ports clk]

# PORT ENVIRONMENT
set data_inputs [all_inputs -no_clocks]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4.0 [all_outputs]

# INPUT DELAYS
set_input_delay -clock clk -max [expr {0.30 * $clk_period}] $data_inputs
set_input_delay -clock clk -min [expr {0.05 * $clk_period}] $data_inputs

# OUTPUT DELAYS
set_output_delay -clock clk -max [expr {0.30 * $clk_period}] [all_outputs]
set_output_delay -clock clk -min 0 [all_outputs]
