#!/usr/bin/env bash
# ============================================================================
# run_tests.sh : build and run the testbenches, total the results
# ============================================================================

# Every runner must end its standard output with "<name>: N passed, N failed"
# and name each failed test on a line "FAIL <test>", because only named
# tests can be excused by the known-failing list.

set -uo pipefail

JOBS=${JOBS:-$(nproc)}
SEED=${SEED:-1}
RUN_TIMEOUT=${RUN_TIMEOUT:-600}
WAVES_ARGS=${WAVES_ARGS:-build/waves}
MODEL_ARGS=${MODEL_ARGS:-}
KNOWN_LIST=dv/known_failing.txt
LONG_RUNS=dv/tb/long_runs.txt
LOG_DIR=${TEST_LOG_DIR:-build/test}
RESULTS=$LOG_DIR/results.tsv
CLOSING='^[A-Za-z0-9_./-]+: [0-9]+ passed, [0-9]+ failed$'
ASSERTION='%Error|%Fatal|Assertion failed'

mkdir -p "$LOG_DIR"
: > "$RESULTS"

# The top-level builds share their harness and model objects through the
# object cache, unless the caller brings a cache of its own
if [[ -z ${HLD_OBJCACHE_DIR:-} ]]; then
    export OBJCACHE=$PWD/scripts/objcache.sh HLD_OBJCACHE_DIR=$(cd "$LOG_DIR" && pwd)/objcache
    rm -rf "$HLD_OBJCACHE_DIR"
    mkdir -p "$HLD_OBJCACHE_DIR"
fi

# HLD_COVERAGE=1 builds every testbench with coverage counters, each run
# writing its data under HLD_COVERAGE_DIR
coverage_build=()
coverage_run=()
if [[ ${HLD_COVERAGE:-0} == 1 ]]; then
    export HLD_COVERAGE_DIR=${HLD_COVERAGE_DIR:-build/coverage/data}
    mkdir -p "$HLD_COVERAGE_DIR"
    coverage_build=(--coverage-line --coverage-user)
fi

# ----------------------------------------------------------------------------
# Result bookkeeping
# ----------------------------------------------------------------------------

# record <runner> <passed> <failed> <status> [failed test names]
record() {
    local name=$1 passed=$2 failed=$3 status=$4
    shift 4
    printf '%s\t%s\t%s\t%s\t%s\n' "$name" "$passed" "$failed" "$status" "$*" >> "$RESULTS"
    printf '%-24s %-16s %s passed, %s failed\n' "$name" "$status" "$passed" "$failed"
}

# run_binary <runner> <log stem> <command ...>
run_binary() {
    local name=$1 stem=$2
    shift 2

    timeout "$RUN_TIMEOUT" "$@" > "$stem.out" 2> "$stem.err"
    score "$name" "$stem" $?
}

# score <runner> <log stem> <exit status>
score() {
    local name=$1 out=$2.out err=$2.err rc=$3 closing passed failed names

    names=$(sed -n -E 's/^FAIL:?[[:space:]]+([^[:space:]:]+).*/\1/p' "$out" | tr '\n' ' ')
    closing=$(grep -v '^[[:space:]]*$' "$out" | tail -n 1)

    if [[ $rc -eq 124 ]]; then
        record "$name" 0 1 "timeout" "$name"
        return
    fi
    if ! [[ $closing =~ $CLOSING ]]; then
        record "$name" 0 1 "no-closing-line" "$name"
        echo "  $name exited with $rc, see $err" >&2
        return
    fi
    passed=$(sed -E 's/.*: ([0-9]+) passed, ([0-9]+) failed$/\1/' <<< "$closing")
    failed=$(sed -E 's/.*: ([0-9]+) passed, ([0-9]+) failed$/\2/' <<< "$closing")
    if [[ $rc -ne 0 && $failed -eq 0 ]]; then
        record "$name" "$passed" 1 "exit-$rc" "$name"
        return
    fi
    # a checker message fails a run that passed, because no passing log
    # may hold one
    if [[ $failed -eq 0 ]] && grep -q -E "$ASSERTION" "$out" "$err" 2> /dev/null; then
        echo "  $name passed with an assertion message in its log" >&2
        record "$name" "$passed" 1 "assertion" "$name"
        return
    fi
    if [[ $failed -gt 0 ]]; then
        record "$name" "$passed" "$failed" "failed" "$names"
    else
        record "$name" "$passed" 0 "ok"
    fi
}

# ----------------------------------------------------------------------------
# Runners
# ----------------------------------------------------------------------------

run_unit() {
    local name=$1 dir=dv/unit/$1 build=build/unit/$1 part
    for part in tb.cpp files.f top.txt; do
        if [[ ! -f $dir/$part ]]; then
            echo "  unit/$name has no $part" >&2
            record "unit/$name" 0 1 "incomplete" "unit/$name"
            return
        fi
    done

    # a clean build each run, so no stale object survives a change
    rm -rf "$build"
    mkdir -p "$build"
    [[ ${HLD_COVERAGE:-0} == 1 ]] && coverage_run=("+verilator+coverage+file+$HLD_COVERAGE_DIR/unit_$name.dat")
    if ! verilator --cc --exe --build -j "$JOBS" --assert --x-assign unique --x-initial unique \
            "${coverage_build[@]}" -Wno-fatal -f "$dir/files.f" --top-module "$(tr -d '[:space:]' < "$dir/top.txt")" \
            "$dir/tb.cpp" -Mdir "$build" -o tb -CFLAGS "-O1 -std=c++17" \
            > "$build/build.log" 2>&1; then
        echo "  unit/$name does not build, see $build/build.log" >&2
        record "unit/$name" 0 1 "build-error" "unit/$name"
        return
    fi
    run_binary "unit/$name" "$build/run" "$build/tb" +verilator+rand+reset+2 "+verilator+seed+$SEED" \
        "${coverage_run[@]}"
}

# run_model <program>: a self-test main in dv/model built with the other
# model sources
run_model() {
    local name=$1 build=build/selftest/$1 sources=() file
    if [[ ! -f dv/model/$name.cpp ]]; then
        echo "  dv/model/$name.cpp is missing" >&2
        record "$name" 0 1 "incomplete" "$name"
        return
    fi

    # other mains belong to other programs
    for file in dv/model/*.cpp; do
        if [[ $file == dv/model/$name.cpp ]] || ! grep -Eq '\bint[[:space:]]+main[[:space:]]*\(' "$file"; then
            sources+=("$file")
        fi
    done

    mkdir -p "$build"
    if ! g++ -O2 -std=c++17 -Isw/include -Idv/model "${sources[@]}" -o "$build/$name" \
            > "$build/build.log" 2>&1; then
        echo "  $name does not build, see $build/build.log" >&2
        record "$name" 0 1 "build-error" "$name"
        return
    fi
    if ! run_waves; then
        record "$name" 0 1 "no-waves" "$name"
        return
    fi
    if [[ $name == model_selftest ]]; then
        # shellcheck disable=SC2086
        run_binary "$name" "$build/run" "$build/$name" $MODEL_ARGS
    else
        run_binary "$name" "$build/run" "$build/$name"
    fi
}

# the waves are generated once per run
waves_state=""
run_waves() {
    if [[ -z $waves_state ]]; then
        mkdir -p build/waves
        # shellcheck disable=SC2086
        if python3 dv/scripts/gen_waves.py $WAVES_ARGS > build/waves/gen_waves.log 2>&1; then
            waves_state=ok
        else
            echo "  gen_waves.py failed, see build/waves/gen_waves.log" >&2
            waves_state=failed
        fi
    fi
    [[ $waves_state == ok ]]
}

# plain_listed: true when LONG_RUNS marks a run plain
plain_listed() {
    [[ -f $LONG_RUNS ]] && grep -v '^#' "$LONG_RUNS" | awk '$4 == "plain" { found = 1 } END { exit !found }'
}

run_top() {
    local build=${HLD_TB_BUILD:-build/tb}
    if ! run_waves; then
        record hld_tb 0 1 "no-waves" hld_tb
        return
    fi
    if ! compgen -G 'dv/tb/*.cpp' > /dev/null; then
        echo "  dv/tb has no sources" >&2
        record hld_tb 0 1 "incomplete" hld_tb
        return
    fi

    # The runs that LONG_RUNS marks plain take a build without counters in
    # a coverage run, made beside the counted one.
    local plain="" plain_pid=""
    if [[ ${HLD_COVERAGE:-0} == 1 && ( $# -eq 0 || $* == --all ) ]] && plain_listed; then
        plain=${build}_plain
        mkdir -p "$plain"
        HLD_COVERAGE=0 HLD_TB_BUILD=$plain bash dv/tb/build.sh > "$plain/build.log" 2>&1 &
        plain_pid=$!
    fi
    mkdir -p "$build"
    if ! HLD_TB_BUILD=$build bash dv/tb/build.sh > "$build/build.log" 2>&1; then
        echo "  hld_tb does not build, see $build/build.log" >&2
        record hld_tb 0 1 "build-error" hld_tb
        [[ -z $plain_pid ]] || wait "$plain_pid"
        return
    fi
    if [[ -n $plain_pid ]] && ! wait "$plain_pid"; then
        echo "  hld_tb without counters does not build, see $plain/build.log" >&2
        record hld_tb 0 1 "build-error" hld_tb
        return
    fi
    export HLD_TB_BUILD=$build
    if [[ $# -eq 0 || $* == --all ]]; then
        run_top_parallel "$build" "$plain"
    else
        run_binary hld_tb "$build/run" "$build/obj/hld_tb" "$@" +verilator+rand+reset+2
    fi
}

# The ASAP7 macro build runs the tests that reach both memory wrappers: the
# actuator tables (hld_ram_1r1w) in swap, the engine stores (hld_ram_sp) in
# eng_regs, and the solve window read across the copy of a starting vector
# in the eng_start_*window* tests. It is built without coverage counters.
# The coverage figures are those of the behavioural memories, and the
# report gave the same figures with and without this build's data.
MACRO_TESTS=(swap eng_regs eng_start_fault_window_32 eng_start_fault_window_32_reverse eng_start_window_copy_32)
# The solve and last good windows read in an engine reset at the load end
MACRO_TESTS+=(eng_reset_load_end_windows)
# Job periods of 0, with ADAPT loads into the actuator tables
MACRO_TESTS+=(eng_period_zero)

run_macros() {
    local build=build/tb_macros name
    mkdir -p "$build"
    if ! HLD_COVERAGE=0 HLD_TB_MACROS=1 HLD_TB_BUILD=$build bash dv/tb/build.sh > "$build/build.log" 2>&1; then
        echo "  hld_tb on the macro models does not build, see $build/build.log" >&2
        record hld_tb_macros 0 1 "build-error" hld_tb_macros
        return
    fi
    for name in "${MACRO_TESTS[@]}"; do
        HLD_TB_BUILD=$build run_binary "hld_tb_macros/$name" "$build/$name" "$build/obj/hld_tb" \
            --test "$name" --seed 1 +verilator+rand+reset+2
    done
}

# Every test and seed runs in a process of its own, JOBS at a time. The
# outputs are joined in list order into one runner output, with a FAIL line
# for each process that timed out or ended without its closing line.
#
# The runs of LONG_RUNS start first, in its order, and the others follow in
# list order. A linearization run takes about half the suite's time alone,
# so started late it would set the end of the whole suite.
#
# run_top_parallel <build> [build without counters]: with the second build,
# the runs that LONG_RUNS marks plain use it and are listed in
# plain_runs.txt, because their counts are missing from the coverage data.
run_top_parallel() {
    local build=$1 plain=${2:-} binary=$1/obj/hld_tb dir=$1/runs list entry name seed kind stem rc closing program
    local passed=0 failed=0 missing points
    local runs=() order=()
    local -A listed=() started=() uncounted=()

    rm -rf "$dir"
    mkdir -p "$dir"
    if ! list=$("$binary" --runs 2> "$build/run.err") || [[ -z $list ]]; then
        echo "  hld_tb --runs failed, see $build/run.err" >&2
        record hld_tb 0 1 "no-run-list" hld_tb
        return
    fi
    mapfile -t runs <<< "$list"

    # start order
    for entry in "${runs[@]}"; do
        read -r name seed <<< "$entry"
        listed["$name $seed"]=1
    done
    : > "$build/plain_runs.txt"
    if [[ -f $LONG_RUNS ]]; then
        while read -r name seed _ kind _; do
            [[ -z $name || $name == '#'* ]] && continue
            if [[ -z ${listed["$name $seed"]:-} ]]; then
                echo "  $LONG_RUNS names $name seed $seed, which hld_tb --runs does not list" >&2
                continue
            fi
            [[ -n ${started["$name $seed"]:-} ]] && continue
            started["$name $seed"]=1
            order+=("$name $seed")
            if [[ -n $plain && $kind == plain ]]; then
                uncounted["$name $seed"]=1
                echo "$name $seed" >> "$build/plain_runs.txt"
            fi
        done < "$LONG_RUNS"
    fi
    for entry in "${runs[@]}"; do
        read -r name seed <<< "$entry"
        [[ -n ${started["$name $seed"]:-} ]] || order+=("$name $seed")
    done

    for entry in "${order[@]}"; do
        read -r name seed <<< "$entry"
        while [[ $(jobs -rp | wc -l) -ge $JOBS ]]; do
            wait -n
        done
        stem=$dir/$name.$seed
        program=$binary
        [[ -z ${uncounted["$name $seed"]:-} ]] || program=$plain/obj/hld_tb
        (
            timeout "$RUN_TIMEOUT" "$program" --test "$name" --seed "$seed" +verilator+rand+reset+2 \
                > "$stem.out" 2> "$stem.err"
            echo $? > "$stem.rc"
        ) &
    done
    wait

    # seconds of every run, longest first, to keep LONG_RUNS current
    sed -n -E 's/^(PASS|FAIL) ([^ ]+) seed=([0-9]+) .* time=([0-9.]+)s$/\2 \3 \4/p' "$dir"/*.out |
        sort -k3,3 -g -r > "$build/durations.txt"

    {
        for entry in "${runs[@]}"; do
            read -r name seed <<< "$entry"
            stem=$dir/$name.$seed
            rc=$(cat "$stem.rc" 2> /dev/null || echo 255)
            closing=$(grep -v '^[[:space:]]*$' "$stem.out" | tail -n 1)
            grep -v -E "$CLOSING" "$stem.out" | grep -v '^    cover '
            if [[ $rc -eq 124 ]]; then
                echo "FAIL $name seed=$seed timed out after ${RUN_TIMEOUT}s"
                failed=$((failed + 1))
            elif ! [[ $closing =~ $CLOSING ]]; then
                echo "FAIL $name seed=$seed exited with $rc without a result, see $stem.err"
                failed=$((failed + 1))
            elif [[ $rc -ne 0 && $closing == *" 0 failed" ]]; then
                echo "FAIL $name seed=$seed exited with $rc"
                failed=$((failed + 1))
            elif grep -q -E "$ASSERTION" "$stem.out" "$stem.err"; then
                echo "FAIL $name seed=$seed assertion message in its log, see $stem.err"
                failed=$((failed + 1))
            else
                passed=$((passed + $(sed -E 's/.*: ([0-9]+) passed, ([0-9]+) failed$/\1/' <<< "$closing")))
                failed=$((failed + $(sed -E 's/.*: ([0-9]+) passed, ([0-9]+) failed$/\2/' <<< "$closing")))
            fi
        done

        # cover counts summed over the processes
        awk '/^    cover / {
                 count = $NF
                 sub(/^    cover +/, "")
                 sub(/ +[0-9]+$/, "")
                 total[$0] += count
             }
             END {
                 for (point in total) printf "    cover %-45s %d\n", point, total[point]
             }' "$dir"/*.out | sort > "$build/covers.txt"
        cat "$build/covers.txt"
        points=$(wc -l < "$build/covers.txt")
        missing=$(awk '$NF == 0' "$build/covers.txt" | wc -l)
        if [[ $points -eq 0 || $missing -gt 0 ]]; then
            echo "FAIL coverage points=$points missing=$missing"
            failed=$((failed + 1))
        else
            echo "PASS coverage points=$points missing=0"
            passed=$((passed + 1))
        fi
        echo "hld_tb: $passed passed, $failed failed"
    } > "$build/run.out"

    score hld_tb "$build/run" 0
}

# ----------------------------------------------------------------------------
# Runner selection
# ----------------------------------------------------------------------------

runners=("$@")
if [[ ${#runners[@]} -eq 0 ]]; then
    for dir in dv/unit/*/; do
        [[ -d $dir ]] && runners+=("unit/$(basename "$dir")")
    done
    if [[ ${#runners[@]} -eq 0 ]]; then
        echo "  no unit testbench under dv/unit" >&2
        record unit 0 1 "incomplete" unit
    fi
    runners+=(model_selftest engine_selftest hld_tb hld_tb_macros)
fi

run_runner() {
    local words
    read -r -a words <<< "$1"
    case "${words[0]}" in
        unit/*)          run_unit "${words[0]#unit/}" ;;
        model_selftest)  run_model model_selftest ;;
        engine_selftest) run_model engine_selftest ;;
        hld_tb)          run_top "${words[@]:1}" ;;
        hld_tb_macros)   run_macros ;;
        *)               echo "  unknown runner $1" >&2
                         record "$1" 0 1 "unknown" "$1" ;;
    esac
}

# The whole top-level suite starts first, in the background, because its
# longest runs set the end of the suite. The other runners follow one after
# the other beside it. The waves are generated before, since both read them.
top=""
others=()
for runner in "${runners[@]}"; do
    if [[ -z $top && ( $runner == hld_tb || $runner == "hld_tb --all" ) ]]; then
        top=$runner
    else
        others+=("$runner")
    fi
done
top_pid=""
if [[ -n $top && ${#others[@]} -gt 0 ]]; then
    run_waves
    run_runner "$top" &
    top_pid=$!
    runners=("${others[@]}")
fi
for runner in "${runners[@]}"; do
    run_runner "$runner"
done
if [[ -n $top_pid ]] && { ! wait "$top_pid" || ! cut -f1 "$RESULTS" | grep -qx hld_tb; }; then
    echo "  the top-level runner ended without its result" >&2
    record hld_tb 0 1 "no-result" hld_tb
fi

# ----------------------------------------------------------------------------
# Known failures and total
# ----------------------------------------------------------------------------

declare -A known=()
if [[ -f $KNOWN_LIST ]]; then
    while read -r entry reason; do
        [[ -z $entry || $entry == '#'* ]] && continue
        if [[ -z $reason ]]; then
            echo "  $KNOWN_LIST names $entry without a reason" >&2
            record known_failing 0 1 "no-reason" known_failing
            continue
        fi
        known[$entry]=1
    done < "$KNOWN_LIST"
fi

total_passed=0
total_failed=0
blocking=0
while IFS=$'\t' read -r name passed failed status names; do
    total_passed=$((total_passed + passed))
    total_failed=$((total_failed + failed))
    [[ $failed -eq 0 ]] && continue

    excused=0
    if [[ -n ${known[$name]:-} ]]; then
        excused=1
    else
        read -r -a listed <<< "$names"
        if [[ ${#listed[@]} -eq $failed ]]; then
            excused=1
            for test in "${listed[@]}"; do
                [[ -n ${known[$test]:-} ]] || excused=0
            done
        fi
    fi
    if [[ $excused -eq 1 ]]; then
        echo "known failing in $name: ${names:-$name}"
    else
        echo "FAILING in $name ($status): ${names:-unnamed}"
        blocking=1
    fi
done < "$RESULTS"

echo "test: $total_passed passed, $total_failed failed"
exit $blocking
