# ============================================================================
# evn.sdc : clock and port constraints of evn_top
# ============================================================================

# ============================================================================
# Clock
# ============================================================================
# Times in ps, the unit of the standard-cell libraries
set clock_period 2500.0

create_clock -name i_clk -period $clock_period [get_ports i_clk]

# ============================================================================
# Port budgets
# ============================================================================
# The neighbouring blocks are assumed to register their ports. Their clock to
# output and wiring take up to 35% of the cycle on each side, and a positive
# minimum of 50 ps is kept for the hold check at layout.
set input_max  [expr {0.35 * $clock_period}]
set input_min  50.0
set output_max [expr {0.35 * $clock_period}]
set output_min 50.0

# Reset is synchronous, so it is budgeted like any data input
set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]

set_input_delay  -clock i_clk -max $input_max  $data_inputs
set_input_delay  -clock i_clk -min $input_min  $data_inputs
set_output_delay -clock i_clk -max $output_max [all_outputs]
set_output_delay -clock i_clk -min $output_min [all_outputs]

# ============================================================================
# Port drive and load
# ============================================================================
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
