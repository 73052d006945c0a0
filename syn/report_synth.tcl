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
set unit_paths $::env(REPORTS_DIR)/synth_unit_paths.rpt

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

# An endpoint pin belongs to the chain of unit instances (u_, g_) above its
# cell, at most three deep. Generate indices are folded, so the four
# paths share one row and so do the eight generators of a stage.
proc endpoint_unit { name } {
    set levels [lrange [split [string map {\\ {}} $name] /] 0 end-2]
    set units {}
    foreach level $levels {
        if { [llength $units] == 3 || ![regexp {^[ug]_} $level] } {
            break
        }
        lappend units [regsub -all {\[[0-9]+\]} $level {[*]}]
    }
    if { [llength $units] == 0 } {
        return top
    }
    return [join $units /]
}

# worst_per_unit fills the dict of worst slack and the dict of the endpoint
# that has it, both keyed by unit
proc worst_per_unit { slack_var pin_var } {
    upvar $slack_var worst
    upvar $pin_var worst_pin
    set worst [dict create]
    set worst_pin [dict create]
    set endpoints [concat [all_registers -data_pins] [all_outputs]]
    foreach pin $endpoints {
        set slack [get_property $pin slack_max]
        if { $slack > 1e20 } {
            continue
        }
        set unit [endpoint_unit [get_full_name $pin]]
        if { ![dict exists $worst $unit] || $slack < [dict get $worst $unit] } {
            dict set worst $unit $slack
            dict set worst_pin $unit $pin
        }
    }
}

# Second column: the path reset is a port in a unit run of hld_tx_path, where
# its 40 % input budget stands in for the register that drives it.
worst_per_unit with_rst_n_excluded unused_pins
if { [llength [get_ports -quiet path_reset]] > 0 } {
    set_false_path -from [get_ports path_reset]
}
worst_per_unit with_resets_excluded worst_pins

set out [open $units w]
puts $out [format "%-44s %12s %12s" unit rst_n_excl resets_excl]
foreach unit [lsort [dict keys $with_rst_n_excluded]] {
    puts $out [format "%-44s %12.1f %12.1f" $unit \
        [dict get $with_rst_n_excluded $unit] [dict get $with_resets_excluded $unit]]
}
close $out

# Worst path of each unit, both resets excluded
set out [open $unit_paths w]
close $out
foreach unit [lsort [dict keys $worst_pins]] {
    set out [open $unit_paths a]
    puts $out "unit $unit"
    close $out
    report_checks -path_delay max -to [dict get $worst_pins $unit] -digits 1 >> $unit_paths
}

puts "report_synth.tcl: wrote $report, $units and $unit_paths"
