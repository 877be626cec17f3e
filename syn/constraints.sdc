# =============================================================================
# constraints.sdc
# Clock, port delays and exceptions at 450 MHz
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
# ASAP7 libraries are in picoseconds.
set clk_period 2222

create_clock -name clk -period $clk_period [get_ports clk]

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
# Neighbouring blocks launch and capture on the same clock. Their logic takes
# at most 30% of the period on either side, and the minimum values model the
# fastest flop output and the largest flop hold time beyond the port.
set input_delay_max   [expr {0.30 * $clk_period}]
set input_delay_min   40
set output_delay_max  [expr {0.30 * $clk_period}]
set output_delay_min  -20

set data_inputs [all_inputs -no_clocks]

set_input_delay  -clock clk -max $input_delay_max  $data_inputs
set_input_delay  -clock clk -min $input_delay_min  $data_inputs
set_output_delay -clock clk -max $output_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.9 [all_outputs]
