# ============================================================================
# constraints.sdc : Headland-DFE timing constraints, ASAP7 (ps)
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------

set clk_period   2712
create_clock -name clk -period $clk_period [get_ports clk]

# ----------------------------------------------------------------------------
# Port budgets
# ----------------------------------------------------------------------------

# Neighbouring blocks spend up to 40 % of the period on their side of each
# port. The minimum values are a neighbouring flop's clock-to-output time
# (inputs) and its hold time (outputs).
set input_max    1085
set input_min      40
set output_max   1085
set output_min    -20

set data_inputs  [delete_from_list [all_inputs] [get_ports clk]]

set_input_delay  -clock clk -max $input_max  $data_inputs
set_input_delay  -clock clk -min $input_min  $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]
