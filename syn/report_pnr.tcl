# ============================================================================
# report_pnr.tcl : figures of a routed unit, sourced at the end of the
# flow's final report (POST_FINAL_REPORT_TCL)
# ============================================================================
#
# Writes $REPORTS_DIR/6_pnr_summary.rpt, one "key value" line each, read by
# scripts/pnr_report.py, and the worst paths of each corner to
# $REPORTS_DIR/6_pnr_paths.rpt. The parasitics are those of the final
# report (extracted from the routed wires).

set summary [open $::env(REPORTS_DIR)/6_pnr_summary.rpt w]
set paths   $::env(REPORTS_DIR)/6_pnr_paths.rpt
puts $summary "top $::env(DESIGN_NAME)"

# ----------------------------------------------------------------------------
# Cells and area
# ----------------------------------------------------------------------------

# Cells are the logic cells, buffers and macros; fill, tap and end cells
# are left out.
set block [ord::get_db_block]
set cells 0
set macros 0
foreach inst [$block getInsts] {
    set master [$inst getMaster]
    set type [$master getType]
    if { [$master isFiller] || [string match CORE_WELLTAP $type] \
             || [string match CORE_SPACER $type] || [string match ENDCAP* $type] } {
        continue
    }
    incr cells
    if { [$master isBlock] } {
        incr macros
    }
}
puts $summary "cells $cells"
puts $summary "macros $macros"

# "Design area <um^2> um^2 <util>% utilization."
sta::redirect_string_begin
report_design_area
set area_line [sta::redirect_string_end]
if { [regexp {Design area ([0-9.]+) um\^2 ([0-9.]+)% utilization} $area_line \
          -> area util] } {
    puts $summary "area_um2 $area"
    puts $summary "utilization_pct $util"
}

# ----------------------------------------------------------------------------
# Routing
# ----------------------------------------------------------------------------

# A signal net with two or more terminals and no routed wire
set unrouted 0
foreach net [$block getNets] {
    if { [$net isSpecial] || [$net getSigType] != "SIGNAL" } {
        continue
    }
    set terms [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
    if { $terms < 2 } {
        continue
    }
    if { [$net getWire] == "NULL" } {
        incr unrouted
    }
}
puts $summary "unrouted_nets $unrouted"

# ----------------------------------------------------------------------------
# Timing
# ----------------------------------------------------------------------------

set out [open $paths w]
close $out
foreach corner $::env(CORNERS) {
    puts $summary "setup_ws_$corner [format %.1f [sta::worst_slack -max -corner $corner]]"
    puts $summary "hold_ws_$corner [format %.1f [sta::worst_slack -min -corner $corner]]"
    report_checks -path_delay max -scenes $corner -group_path_count 3 \
        -fields {slew cap fanout} -digits 1 >> $paths
    report_checks -path_delay min -scenes $corner -group_path_count 3 \
        -digits 1 >> $paths
}
report_check_types -max_slew -max_capacitance -max_fanout -violators >> $paths
close $summary
