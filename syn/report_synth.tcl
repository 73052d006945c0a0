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
set units   $::env(REPORTS_DIR)/synth_unit_slack.rpt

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

# ----------------------------------------------------------------------------
# Worst setup slack per unit
# ----------------------------------------------------------------------------

# An endpoint belongs to the instance named by the first level of its path,
# or by the first two levels when the second is a unit instance (u_, g_).
# Generate indices are folded, so the eight generators share one row.
proc endpoint_unit { name } {
    set levels [split $name /]
    if { [llength $levels] < 3 || ![regexp {^[ug]_} [lindex $levels 0]] } {
        return top
    }
    set unit [lindex $levels 0]
    set second [lindex $levels 1]
    if { [llength $levels] > 3 && [regexp {^[ug]_} $second] } {
        append unit / [regsub -all {\[[0-9]+\]} $second {[*]}]
    }
    return $unit
}

proc worst_per_unit { } {
    set worst [dict create]
    set endpoints [concat [all_registers -data_pins] [all_outputs]]
    foreach pin $endpoints {
        set slack [get_property $pin slack_max]
        if { $slack > 1e20 } {
            continue
        }
        set unit [endpoint_unit [get_full_name $pin]]
        if { ![dict exists $worst $unit] || $slack < [dict get $worst $unit] } {
            dict set worst $unit $slack
        }
    }
    return $worst
}

# Second column: the path reset is a port in a unit run of hld_tx_path, where
# its 40 % input budget stands in for the register that drives it.
set with_rst_n_excluded [worst_per_unit]
if { [llength [get_ports -quiet path_reset]] > 0 } {
    set_false_path -from [get_ports path_reset]
}
set with_resets_excluded [worst_per_unit]

set out [open $units w]
puts $out [format "%-28s %12s %12s" unit rst_n_excl resets_excl]
foreach unit [lsort [dict keys $with_rst_n_excluded]] {
    puts $out [format "%-28s %12.1f %12.1f" $unit \
        [dict get $with_rst_n_excluded $unit] [dict get $with_resets_excluded $unit]]
}
close $out

puts "report_synth.tcl: wrote $report and $units"
