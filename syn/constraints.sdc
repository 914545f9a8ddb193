# CLOCK
# 600 MHz core clock, in the picoseconds of the ASAP7 libraries
set clock_period 1667
create_clock -name core_clock -period $clock_period [get_ports i_clk]

# PORT DELAYS
# The cores, the fence bus and the memory side register both ends, so each
# port gets a third of the period outside the block at most.
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock core_clock -max [expr {0.30 * $clock_period}] $data_inputs
set_input_delay -clock core_clock -min 40 $data_inputs
set_output_delay -clock core_clock -max [expr {0.30 * $clock_period}] [all_outputs]
set_output_delay -clock core_clock -min -20 [all_outputs]

# PORT LOADS
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
