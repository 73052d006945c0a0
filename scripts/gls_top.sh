#!/usr/bin/env bash
# ============================================================================
# gls_top.sh : gate-level checks of the whole-design netlist
# ============================================================================
set -euo pipefail
cd "$(dirname "$0")/.."

mode=${1:?usage: gls_top.sh compare|reset}
results=build/syn/results/asap7/hld_dfe/base
netlist=${NETLIST:-}
if [[ -z $netlist ]]; then
    netlist=$results/1_2_yosys.v
    [[ -f $netlist ]] || netlist=$results/1_synth.v
fi
test_name=${GLS_TEST:-reg_access}
seed=${GLS_SEED:-1}
build_timeout=${GLS_BUILD_TIMEOUT:-7200}
run_timeout=${GLS_RUN_TIMEOUT:-3600}
memory_limit_mb=${GLS_MEMORY_MB:-18432}
available_floor_mb=${GLS_AVAILABLE_MB:-1536}
cells=${FLOW_HOME:?}/platforms/asap7/verilog/stdcell
work=build/gls/top
macros=(dv/models/fakeregfile_128x64.v dv/models/fakeram7_2048x39.v)

fail() {
    echo "gls-top: FAIL $mode: $*"
    exit 1
}

# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------
[[ -f $netlist ]] || fail "no netlist $netlist"
cell_models=("$cells"/asap7sc7p5t_*RVT*.v)
[[ -f ${cell_models[0]} && -f $cells/empty.v ]] || fail "no ASAP7 cell models in $cells"
mkdir -p "$work"
echo "gls-top: netlist $netlist ($(du -m "$netlist" | cut -f1) MB)"

# ----------------------------------------------------------------------------
# Resident memory watch
# ----------------------------------------------------------------------------
# watched <log> <command ...> runs the command in a process group of its
# own, samples the resident memory of the whole group twice a second, stops the
# group above the limit or when the machine has less than GLS_AVAILABLE_MB
# left, because the machine is shared, and writes time and peak to
# <log>.figures.
watched() {
    local log=$1 pid peak=0 rss available start status=0
    shift
    start=$(date +%s)
    setsid "$@" > "$log" 2>&1 &
    pid=$!
    echo "$pid" > "$log.pid"
    while kill -0 "$pid" 2> /dev/null; do
        rss=$(ps -eo pgid=,rss= | awk -v group="$pid" '$1 == group { sum += $2 } END { print int(sum / 1024) }')
        (( rss > peak )) && peak=$rss
        available=$(awk '/^MemAvailable:/ { print int($2 / 1024) }' /proc/meminfo)
        if (( rss > memory_limit_mb || available < available_floor_mb )); then
            echo "gls-top: resident memory $rss MB (limit $memory_limit_mb MB), $available MB left on the machine, stopped" >> "$log"
            kill -- -"$pid" 2> /dev/null || true
            wait "$pid" 2> /dev/null || true
            echo "seconds=$(( $(date +%s) - start )) peak_mb=$peak available_mb=$available status=memory" > "$log.figures"
            return 3
        fi
        sleep 0.5
    done
    wait "$pid" || status=$?
    echo "seconds=$(( $(date +%s) - start )) peak_mb=$peak status=$status" > "$log.figures"
    return "$status"
}

# ----------------------------------------------------------------------------
# Cell views
# ----------------------------------------------------------------------------
# Verilator takes the cells as modules that Yosys writes from the function
# of each cell in the Liberty files (GLS_CELLS=liberty, the default),
# because it evaluates the table-based flip-flops of the Verilog models
# without nonblocking order: in the pulse builder's product pipeline one
# stage took the value its neighbour had just stored. Icarus takes the
# Verilog models.
liberty_cells() {
    bash scripts/gls_cells.sh "$work/cells.v" || fail "no Liberty cell views"
    cell_models=("$work/cells.v")
}

# ----------------------------------------------------------------------------
# Same test on RTL and netlist, port traces compared
# ----------------------------------------------------------------------------
if [[ $mode == compare ]]; then
    [[ ${GLS_CELLS:-liberty} == liberty ]] && liberty_cells

    # GLS_HIER_BLOCKS names RTL modules whose netlist modules Verilator
    # builds once each as hierarchy blocks, compiled without optimization
    vflags=${GLS_VFLAGS:-}
    sources=("$netlist")
    if [[ -n ${GLS_HIER_BLOCKS:-} ]]; then
        block_args=()
        for block in $GLS_HIER_BLOCKS; do block_args+=(--hier-block "$block"); done
        rm -rf "$work/modules"
        python3 dv/gls/gls_bench.py plain "$netlist" hld_dfe_top "$work/modules" --vlt "$work/blocks.vlt" \
            "${block_args[@]}" || fail "netlist names not converted"
        sources=(-y "$PWD/$work/modules" "$PWD/$work/modules/hld_dfe_top.v")
        vflags+=" --hierarchical $PWD/$work/blocks.vlt -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_GLOBAL=-O0"
    fi

    {
        printf '%s\n' "${sources[@]}" "${macros[@]}" "${cell_models[@]}" "$cells/empty.v"
    } > "$work/netlist.f"

    # The RTL build runs beside the netlist build, one compile job each.
    # GLS_RTL_TB names an RTL harness built with HLD_TB_MACROS=1 from this
    # tree instead, and the netlist build then takes two jobs.
    gate_jobs=1
    rtl_tb=${GLS_RTL_TB:-}
    if [[ -n $rtl_tb ]]; then
        [[ -x $rtl_tb ]] || fail "no RTL harness $rtl_tb"
        gate_jobs=2
    else
        rtl_tb=$work/rtl/obj/hld_tb
        watched "$work/rtl_build.log" timeout "$build_timeout" env HLD_TB_BUILD=$work/rtl HLD_TB_MACROS=1 \
            JOBS=1 bash dv/tb/build.sh &
        rtl_build=$!
    fi

    # GLS_VFLAGS adds Verilator options to the netlist build only
    status=0
    gate_jobs=${GLS_JOBS:-$gate_jobs}
    watched "$work/gate_build.log" timeout "$build_timeout" env HLD_TB_BUILD=$work/gate HLD_TB_NETLIST=$work/netlist.f \
        HLD_TB_VFLAGS="-Wno-lint -Wno-style -Wno-SPECIFYIGN -Wno-TIMESCALEMOD $vflags" \
        JOBS=$gate_jobs bash dv/tb/build.sh || status=$?
    echo "gls-top: netlist build $(cat "$work/gate_build.log.figures")"
    if [[ $status -ne 0 ]]; then
        if [[ -z ${GLS_RTL_TB:-} && -s $work/rtl_build.log.pid ]]; then
            kill -- -"$(cat "$work/rtl_build.log.pid")" 2> /dev/null || true
        fi
        tail -5 "$work/gate_build.log"
        fail "netlist build failed, see $work/gate_build.log"
    fi

    if [[ -z ${GLS_RTL_TB:-} ]]; then
        status=0
        wait "$rtl_build" || status=$?
        echo "gls-top: RTL build $(cat "$work/rtl_build.log.figures")"
        [[ $status -eq 0 ]] || fail "RTL build failed, see $work/rtl_build.log"
    else
        echo "gls-top: RTL harness $rtl_tb"
    fi

    for side in rtl gate; do
        status=0
        rm -f "$work/$side.trace"*
        watched "$work/$side.log" timeout "$run_timeout" env HLD_TB_PORT_TRACE=$work/$side.trace \
            "$([[ $side == rtl ]] && echo "$rtl_tb" || echo "$work/gate/obj/hld_tb")" --test "$test_name" --seed "$seed" +verilator+rand+reset+2 || status=$?
        echo "gls-top: $side run $(cat "$work/$side.log.figures")"
        grep -E '^(PASS|FAIL) ' "$work/$side.log" || true
        [[ $status -eq 0 || $side == gate ]] || fail "the RTL run of $test_name did not pass, see $work/rtl.log"
        [[ $status -ne 124 ]] || fail "$side run timed out after $run_timeout s"
        [[ -s $work/$side.trace ]] || fail "no port trace from the $side run"
    done

    # every path and the register port must appear in the reference trace
    for path in 0 1 2 3; do
        grep -q -E "^[0-9]+ dac $path " "$work/rtl.trace" || fail "no DAC beat of path $path in the RTL trace"
    done
    grep -q -E '^[0-9]+ rresp ' "$work/rtl.trace" || fail "no register read in the RTL trace"
    unparsed=$(grep -v -E '^[0-9]+ (dac [0-3]( -?[0-9]+){4}|bresp [0-3]|rresp [0-3] [0-9A-F]{8}|control [0-9A-F]+)$' \
        "$work/rtl.trace" "$work/gate.trace" || true)
    [[ -z $unparsed ]] || { echo "$unparsed" | head -5 || true; fail "unparsed trace lines"; }

    counts() { awk '{ n[$2]++ } END { printf "%d DAC beats, %d read and %d write responses, %d control changes", n["dac"], n["rresp"], n["bresp"], n["control"] }' "$1"; }
    echo "gls-top: RTL trace $(counts "$work/rtl.trace")"
    echo "gls-top: netlist trace $(counts "$work/gate.trace")"
    if ! cmp -s "$work/rtl.trace" "$work/gate.trace"; then
        diff "$work/rtl.trace" "$work/gate.trace" | head -10 || true
        fail "netlist trace differs from the RTL trace"
    fi
    grep -q -E "^PASS $test_name " "$work/gate.log" || fail "the netlist run of $test_name did not pass, see $work/gate.log"
    echo "gls-top: PASS $test_name seed $seed, netlist trace identical to the RTL trace"
    exit 0
fi

# ----------------------------------------------------------------------------
# Reset from X in Icarus
# ----------------------------------------------------------------------------
if [[ $mode == reset ]]; then
    top=hld_dfe_top
    controls=s_axis_tx_tready,m_axis_dac_tvalid,s_axis_obs_tready,obs_path_sel,s_axil_awready,s_axil_wready,s_axil_bresp,s_axil_bvalid,s_axil_arready,s_axil_rresp,s_axil_rvalid,irq
    low=s_axis_tx_tready,m_axis_dac_tvalid,s_axis_obs_tready,s_axil_awready,s_axil_wready,s_axil_bvalid,s_axil_arready,s_axil_rvalid,irq
    high=s_axis_tx_tready,s_axil_awready,s_axil_wready,s_axil_arready,s_axis_obs_tready
    python3 dv/gls/gls_bench.py reset "$netlist" "$top" "$work/reset_tb.v" \
        --known "$controls" --low "$low" --high-after "$high" || fail "bench not generated"

    status=0
    watched "$work/reset_build.log" timeout "$build_timeout" iverilog -o "$work/reset.vvp" -s gls_reset_tb \
        "$work/reset_tb.v" "$netlist" "${macros[@]}" "${cell_models[@]}" "$cells/empty.v" || status=$?
    echo "gls-top: Icarus build $(cat "$work/reset_build.log.figures")"
    [[ $status -eq 0 ]] || { tail -5 "$work/reset_build.log"; fail "Icarus build failed, see $work/reset_build.log"; }
    # one known complaint per cell with an edge path under ifnone
    other=$(grep -v -E 'sorry: ifnone with an edge-sensitive path is not supported\.$' "$work/reset_build.log" || true)
    [[ -z $other ]] || { echo "$other" | head -5 || true; fail "Icarus messages in $work/reset_build.log"; }

    status=0
    watched "$work/reset.log" timeout "$run_timeout" vvp -n "$work/reset.vvp" "+seed=$seed" || status=$?
    echo "gls-top: Icarus run $(cat "$work/reset.log.figures")"
    [[ $status -ne 124 ]] || fail "run timed out after $run_timeout s"
    unparsed=$(grep -v -E '^(known (control|data) [A-Za-z0-9_]+ from clock -?[0-9]+|unknown clock [0-9]+ .*|not (low in|high after) reset clock .*|gls_reset: (PASS|FAIL) .*|.*: \$finish called at [0-9]+ .*)$' "$work/reset.log" || true)
    [[ -z $unparsed ]] || { echo "$unparsed" | head -5 || true; fail "unparsed lines in $work/reset.log"; }
    grep -E '^(known control|unknown|not)' "$work/reset.log" | head -40 || true
    result=$(grep '^gls_reset:' "$work/reset.log" || true)
    [[ -n $result ]] || fail "no result line, exit $status"
    echo "$result"
    [[ $status -eq 0 && $result == "gls_reset: PASS "* ]] || fail "see $work/reset.log"
    echo "gls-top: PASS reset"
    exit 0
fi

fail "unknown mode"
