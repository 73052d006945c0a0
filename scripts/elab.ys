# ============================================================================
# elab.ys : elaboration check for latches, loops and drivers
# ============================================================================

# Keep the hierarchy while reading, as the synthesis flow does. The flattening
# read merged the loop variables of sibling instances into false multiple
# drivers.
read_slang -f rtl/hld_dfe.f --top hld_dfe_top --keep-hierarchy
hierarchy -check -top hld_dfe_top
proc
flatten

# reports
tee -q -o build/elab/latches.log select -list t:$dlatch t:$adlatch t:$dlatchsr t:$_DLATCH_* t:$_DLATCHSR_*
tee -q -o build/elab/check.log check

# verdicts
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$_DLATCH_* t:$_DLATCHSR_*
check -assert
