# ============================================================================
# constraints.sdc : 480 MHz timing constraints of every block
# ============================================================================
# ASAP7 time unit is the picosecond.

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
set clock_name       clk
set clock_period     2083
set clock_uncertainty  50
set clock_transition   20

create_clock -name $clock_name -period $clock_period [get_ports clk]
set_clock_uncertainty $clock_uncertainty [get_clocks $clock_name]
set_clock_transition  $clock_transition  [get_clocks $clock_name]

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------
# The neighbour of a block port keeps 30% of the period. The minimum input
# delay is one fast-corner flop clock-to-output. The minimum output delay is
# negative because it stands for the hold time of the receiving flop.
set input_delay_max  [expr {0.30 * $clock_period}]
set input_delay_min  40
set output_delay_max [expr {0.30 * $clock_period}]
set output_delay_min -20

set data_inputs [all_inputs -no_clocks]

set_input_delay  -max $input_delay_max  -clock $clock_name $data_inputs
set_input_delay  -min $input_delay_min  -clock $clock_name $data_inputs
set_output_delay -max $output_delay_max -clock $clock_name [all_outputs]
set_output_delay -min $output_delay_min -clock $clock_name [all_outputs]

# ----------------------------------------------------------------------------
# Port drive and load
# ----------------------------------------------------------------------------
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
