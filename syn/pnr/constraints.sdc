# =============================================================================
# constraints.sdc : layout clock and port timing, ASAP7 at 425 MHz
# =============================================================================
# Times in ps and loads in fF, the units of the ASAP7 cell libraries.

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
set clk_period 2353

create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold  10 [get_clocks clk]
set_clock_transition         20 [get_clocks clk]

# -----------------------------------------------------------------------------
# Port budgets
# -----------------------------------------------------------------------------
# Every port but the clock gets 30 % of the period outside the block. The
# minimum output delay stands for a hold requirement of 50 ps at the
# receiving flop. The reset input is given the same budget as the data
# inputs and is timed by recovery and removal checks.
set in_delay_max   700
set in_delay_min   50
set out_delay_max  700
set out_delay_min  -50
set in_driver      BUFx2_ASAP7_75t_R
set out_load       4.0

set clk_port   [get_ports clk_i]
set all_in     [delete_from_list [all_inputs] $clk_port]
set all_out    [all_outputs]

set_input_delay  -max $in_delay_max  -clock clk $all_in
set_input_delay  -min $in_delay_min  -clock clk $all_in
set_output_delay -max $out_delay_max -clock clk $all_out
set_output_delay -min $out_delay_min -clock clk $all_out

# -----------------------------------------------------------------------------
# Drive and load
# -----------------------------------------------------------------------------
set_driving_cell -lib_cell $in_driver -pin Y $all_in
set_load $out_load $all_out
