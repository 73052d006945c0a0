# ============================================================================
# hold_buffers.tcl : resizer buffer cap for hold repair
# ============================================================================

# Sourced before clock tree synthesis (PRE_CTS_TCL) in a unit whose input
# ports mostly load flops directly. Each such input is padded up to the
# clock insertion delay of the unit, which takes more buffers than the
# resizer's default cap of 20 % of the instances, so the cap of the repair
# after the clock tree is raised to HLD_MAX_BUFFER_PERCENT.
rename repair_timing_helper repair_timing_helper_flow

proc repair_timing_helper { args } {
    repair_timing_helper_flow -max_buffer_percent $::env(HLD_MAX_BUFFER_PERCENT) {*}$args
}
