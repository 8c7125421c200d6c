# =============================================================================
# constraint.sdc
# Core clock and port budgets at 600 MHz
# =============================================================================

# ASAP7 libraries time in picoseconds
set clk_period 1667

create_clock -name clk -period $clk_period [get_ports clk]

# -----------------------------------------------------------------------------
# Port budgets
# -----------------------------------------------------------------------------

# Every port meets a flop on clk in the serializer or in a neighbouring unit.
# The max values leave that side a fifth of the period for its clock-to-output
# or setup and the wire. The min input value sits just under the fastest
# clock-to-output of an ASAP7 flop at the fast corner (34 ps), and the min
# output value assumes a far flop with no hold requirement.
set input_delay_max  [expr {0.2 * $clk_period}]
set input_delay_min  30
set output_delay_max [expr {0.2 * $clk_period}]
set output_delay_min 0

set_input_delay  -clock clk -max $input_delay_max  [all_inputs -no_clocks]
set_input_delay  -clock clk -min $input_delay_min  [all_inputs -no_clocks]
set_output_delay -clock clk -max $output_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min [all_outputs]
