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

# Every data port has a maximum and a minimum delay, relative to the ideal
# clock at the port; the clock port has none.
#
# Maximum (setup): the neighbouring block spends up to 40 % of the period
# (1085 ps) on its side of each port, its clock-to-output and wire for an
# input, its logic and set-up time for an output. A unit keeps the other
# 60 % (1627 ps), less its own clock insertion delay after clock tree
# synthesis. The budget holds between units of this design, whose ports are
# registered on at least one side.
#
# Minimum (hold): an input changes no earlier than 40 ps after the edge,
# the clock-to-output time of the fastest neighbouring flop at the BC
# corner. An output must not change until 20 ps after the edge (a minimum
# delay of -20 ps), the hold time of a neighbouring flop and the skew
# between the two clock trees. Hold repair after clock tree synthesis pads
# the input paths that are shorter than the unit's insertion delay.
#
# The reset input is timed as a data input with the same budget: it comes
# from a reset synchronizer flop in the neighbouring block.
set input_max    1085
set input_min      40
set output_max   1085
set output_min    -20

set data_inputs  [delete_from_list [all_inputs] [get_ports clk]]

set_input_delay  -clock clk -max $input_max  $data_inputs
set_input_delay  -clock clk -min $input_min  $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]
