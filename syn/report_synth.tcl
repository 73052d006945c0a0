# ============================================================================
# report_synth.tcl : worst paths of the synthesized netlist
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Reset paths are left out before placement, because the reset nets are
# not yet buffered and their fanout swamps the data paths.
set_false_path -from [get_ports rst_n]

set summary $::env(REPORTS_DIR)/synth_paths_summary.rpt
set report  $::env(REPORTS_DIR)/synth_paths.rpt

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------

report_wns -digits 1 > $summary
report_tns -digits 1 >> $summary
report_checks -path_delay max -group_path_count 10 -format end -digits 1 >> $summary
report_checks -path_delay min -group_path_count 5 -format end -digits 1 >> $summary

# ----------------------------------------------------------------------------
# Setup and hold paths
# ----------------------------------------------------------------------------

report_checks -path_delay max -group_path_count 10 -fields {slew cap fanout} \
    -digits 1 > $report
report_checks -path_delay min -group_path_count 5 -digits 1 >> $report
report_check_types -max_slew -max_capacitance -max_fanout -violators >> $report
report_checks -unconstrained -group_path_count 5 -digits 1 >> $report
puts "report_synth.tcl: wrote $report"
