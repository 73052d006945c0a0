#!/usr/bin/env bash
# ============================================================================
# gls_unit.sh : gate-level checks of one laid-out unit
# ============================================================================
set -euo pipefail
cd "$(dirname "$0")/.."

mode=${1:?usage: gls_unit.sh compare|reset}
unit=${GLS_UNIT:?GLS_UNIT names a unit of syn/pnr_units.mk}
top=${GLS_TOP:?}
defines=${GLS_DEFINES:-}
netlist=${NETLIST:-build/pnr/$unit/results/asap7/hld_dfe/base/6_final.v}
seed=${GLS_SEED:-1}
clocks=${GLS_CLOCKS:-20000}
build_timeout=${GLS_BUILD_TIMEOUT:-3600}
run_timeout=${GLS_RUN_TIMEOUT:-1800}
cells=${FLOW_HOME:?}/platforms/asap7/verilog/stdcell
work=build/gls/$unit
macros=(dv/models/fakeregfile_128x64.v dv/models/fakeram7_2048x39.v)

fail() {
    echo "gls-unit: FAIL $unit $mode: $*"
    exit 1
}

# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------
[[ -f $netlist ]] || fail "no netlist $netlist"
cell_models=("$cells"/asap7sc7p5t_*RVT*.v)
[[ -f ${cell_models[0]} && -f $cells/empty.v ]] || fail "no ASAP7 cell models in $cells"

row=$(awk -v unit="$unit" '$1 == unit' dv/gls/units.txt)
[[ -n $row ]] || fail "no row in dv/gls/units.txt"
read -r _ controls low stimulus <<< "$row"
[[ $controls == all ]] && controls=""
[[ $low == - ]] && low=""
[[ $stimulus == - ]] && stimulus=""

# top parameters of the unit's layout, VERILOG_TOP_PARAMS="NAME VALUE ..."
vars=${GLS_VARS:-}
params=()
shown=""
if [[ $vars == *VERILOG_TOP_PARAMS* ]]; then
    [[ $vars =~ VERILOG_TOP_PARAMS=\"([^\"]*)\" ]] || fail "VERILOG_TOP_PARAMS not parsed in: $vars"
    read -r -a words <<< "${BASH_REMATCH[1]}"
    (( ${#words[@]} > 0 && ${#words[@]} % 2 == 0 )) || fail "VERILOG_TOP_PARAMS is not NAME VALUE pairs: ${BASH_REMATCH[1]}"
    for (( k = 0; k < ${#words[@]}; k += 2 )); do
        params+=(--param "${words[k]}=${words[k + 1]}")
        shown+=" ${words[k]}=${words[k + 1]}"
    done
fi

mkdir -p "$work"
echo "gls-unit: $unit ($top $defines$shown), netlist $netlist"

# A netlist of the whole design holds the unit as one shared module, so the
# unit's module and the modules below it are taken out of the netlist.
python3 dv/gls/gls_bench.py extract "$netlist" "$top" "$work/netlist.v" || fail "no module of $top in the netlist"

# The layout run keeps the sources it was built from next to its results.
source_copy=$(dirname "$netlist")/../../../../src/rtl
if [[ -d $source_copy ]]; then
    if diff -rq rtl "$source_copy" > /dev/null; then
        echo "gls-unit: the netlist was built from the RTL of this tree"
    else
        echo "gls-unit: the netlist was built from RTL that differs from this tree"
    fi
fi

# ----------------------------------------------------------------------------
# RTL against netlist in Verilator
# ----------------------------------------------------------------------------
if [[ $mode == compare ]]; then
    # OUTPUT?FLAG=V compares a data output only while the RTL flag is V
    stimulus_args=()
    read -r -a items <<< "$stimulus"
    for item in "${items[@]}"; do
        if [[ $item == *'?'* ]]; then
            stimulus_args+=(--qualify "$item")
        else
            stimulus_args+=(--stimulus "$item")
        fi
    done

    # Liberty cell views by default, see gls_top.sh
    compare_cells=("${cell_models[@]}" "$cells/empty.v")
    if [[ ${GLS_CELLS:-liberty} == liberty ]]; then
        bash scripts/gls_cells.sh "$work/cells.v" || fail "no Liberty cell views"
        compare_cells=("$work/cells.v" "$cells/empty.v")
    fi
    python3 dv/gls/gls_bench.py rename "$work/netlist.v" "$top" "$work/gate.v" || fail "netlist not renamed"
    python3 dv/gls/gls_bench.py compare "$work/netlist.v" "$top" "$work/compare_tb.sv" --gate-top "gate_$top" \
        --clocks "$clocks" "${stimulus_args[@]}" "${params[@]}" || fail "bench not generated"

    # size defines of the unit's layout, -D NAME=VALUE as +define+
    vdefines=()
    for word in $defines; do [[ $word == -D ]] || vdefines+=("+define+$word"); done

    rm -rf "$work/obj"
    start=$(date +%s)
    # The compiler runs without optimization: at -Os a 17,800-cell netlist
    # took seven minutes to compile for a run of seconds.
    if ! timeout "$build_timeout" /usr/bin/time -v verilator --binary --timing -j "${JOBS:-2}" \
        --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN -Wno-TIMESCALEMOD \
        -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0 \
        +define+HLD_ASAP7_MACROS "${vdefines[@]}" -f rtl/hld_dfe.f "${macros[@]}" \
        "$work/gate.v" "${compare_cells[@]}" "$work/compare_tb.sv" \
        --top-module gls_compare_tb -Mdir "$work/obj" -o compare > "$work/compare_build.log" 2>&1; then
        tail -5 "$work/compare_build.log"
        fail "Verilator build failed or timed out, see $work/compare_build.log"
    fi
    echo "gls-unit: build $(( $(date +%s) - start )) s, peak $(awk '/Maximum resident/ {printf "%.0f MB", $NF / 1024}' "$work/compare_build.log")"

    status=0
    timeout "$run_timeout" "$work/obj/compare" "+seed=$seed" "+verilator+seed+$seed" +verilator+rand+reset+2 \
        > "$work/compare.log" 2>&1 || status=$?
    [[ $status -eq 124 ]] && fail "run timed out after $run_timeout s"
    unparsed=$(grep -v -E '^(toggles [A-Za-z0-9_]+ [0-9]+ mismatches [0-9]+ first -?[0-9]+ last -?[0-9]+|mismatch clock [0-9]+ .*|gls_compare: (PASS|FAIL) .*|- .*)$' "$work/compare.log" || true)
    [[ -z $unparsed ]] || { echo "$unparsed" | head -5 || true; fail "unparsed lines in $work/compare.log"; }
    grep -E '^(toggles|mismatch)' "$work/compare.log" || true
    result=$(grep '^gls_compare:' "$work/compare.log" || true)
    [[ -n $result ]] || fail "no result line, exit $status"
    echo "$result"
    [[ $status -eq 0 && $result == "gls_compare: PASS "* ]] || fail "see $work/compare.log"
    echo "gls-unit: PASS $unit compare"
    exit 0
fi

# ----------------------------------------------------------------------------
# Reset from X in Icarus
# ----------------------------------------------------------------------------
if [[ $mode == reset ]]; then
    # A unit whose outputs are all data without a reset has nothing to
    # check, which is reported as a failure rather than a pass.
    if [[ $controls == none ]]; then
        fail "no output of the unit is reset, the check does not apply"
    fi
    python3 dv/gls/gls_bench.py reset "$work/netlist.v" "$top" "$work/reset_tb.v" \
        --known "$controls" --low "$low" || fail "bench not generated"
    if ! timeout "$build_timeout" iverilog -o "$work/reset.vvp" -s gls_reset_tb "$work/reset_tb.v" "$work/netlist.v" \
        "${macros[@]}" "${cell_models[@]}" "$cells/empty.v" > "$work/reset_build.log" 2>&1; then
        tail -5 "$work/reset_build.log"
        fail "Icarus build failed or timed out, see $work/reset_build.log"
    fi
    # The cell models give one known complaint per cell with an edge path
    # under ifnone, which Icarus ignores. Any other message fails.
    other=$(grep -v -E 'sorry: ifnone with an edge-sensitive path is not supported\.$' "$work/reset_build.log" || true)
    [[ -z $other ]] || { echo "$other" | head -5 || true; fail "Icarus messages in $work/reset_build.log"; }

    status=0
    timeout "$run_timeout" vvp -n "$work/reset.vvp" "+seed=$seed" > "$work/reset.log" 2>&1 || status=$?
    [[ $status -eq 124 ]] && fail "run timed out after $run_timeout s"
    unparsed=$(grep -v -E '^(known (control|data) [A-Za-z0-9_]+ from clock -?[0-9]+|unknown clock [0-9]+ .*|not (low in|high after) reset clock .*|gls_reset: (PASS|FAIL) .*|.*: \$finish called at [0-9]+ .*)$' "$work/reset.log" || true)
    [[ -z $unparsed ]] || { echo "$unparsed" | head -5 || true; fail "unparsed lines in $work/reset.log"; }
    grep -E '^(known|unknown|not)' "$work/reset.log" | head -40 || true
    result=$(grep '^gls_reset:' "$work/reset.log" || true)
    [[ -n $result ]] || fail "no result line, exit $status"
    echo "$result"
    [[ $status -eq 0 && $result == "gls_reset: PASS "* ]] || fail "see $work/reset.log"
    echo "gls-unit: PASS $unit reset"
    exit 0
fi

fail "unknown mode"
