#!/usr/bin/env bash
# ============================================================================
# run_mutants.sh : run every drawn mutant against its test
# ============================================================================

set -uo pipefail

ROOT=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)
cd "$ROOT" || exit 1
TABLE=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
WAIVERS=${MUTANT_WAIVERS:-dv/mutants/waivers.tsv}
UNITS=${MUTANT_UNITS:-}
ROWS=${MUTANT_ROWS:-}
# rows left out of a run, each named with its reason in dv/mutants/ci_skip.txt
SKIP=${MUTANT_SKIP:-}
JOBS=${JOBS:-2}
PROOF_TIMEOUT=${PROOF_TIMEOUT:-600}
WORK=build/mutants
RESULTS=$WORK/results
SUMMARY=$WORK/summary.tsv
MAX_WAIVED=2

if [[ ! -f $TABLE ]]; then
    echo "mutants: $TABLE does not exist, the table has not been drawn" >&2
    exit 1
fi
rm -rf "$RESULTS"
mkdir -p "$RESULTS" "$WORK/objcache"
printf 'id\tunit\tclass\ttest\tresult\tline\tseconds\n' > "$SUMMARY"

# Every copy builds on one job with ungrouped Verilator output, so a mutant
# recompiles only the output files its fault changes and takes every other
# object from the cache. The model is compiled without optimisation, which
# costs less than it saves, because a test runs for seconds and a large
# output file compiles for minutes. The harness keeps its own flags.
export OBJCACHE=$ROOT/scripts/objcache.sh
export HLD_OBJCACHE_DIR=$ROOT/$WORK/objcache
export HLD_TB_VFLAGS="--output-groups 0 -CFLAGS -O0"

# ----------------------------------------------------------------------------
# Tree copies and runs
# ----------------------------------------------------------------------------

# copy_tree <dir> <test>
# The copy is taken from the committed tree, so work in progress in the
# checkout never leaks into a mutant run. A project check also needs the
# Makefile, the flow settings it includes and the scripts it calls.
copy_tree() {
    local extra=()
    [[ $2 == check/* ]] && extra=(Makefile syn scripts)
    rm -rf "$1"
    mkdir -p "$1"
    git archive HEAD rtl dv sw "${extra[@]}" | tar -x -C "$1"
}

# run_test <dir> <test> [jobs]: prints the runner status of results.tsv
run_test() {
    (cd "$1" && JOBS=${3:-1} bash "$ROOT/scripts/run_tests.sh" "$2") > "$1/run_tests.log" 2>&1
    cut -f4 "$1/build/test/results.tsv" 2> /dev/null | head -n 1
}

# ----------------------------------------------------------------------------
# Project checks
# ----------------------------------------------------------------------------

# A check kills only with a finding of its own kind, a lint warning on the
# mutated statement or a net flagged by the elaboration check pass. A front
# end error, a crash or a missing tool is never a kill.
CHECKS="lint elab"
CHECK_TIMEOUT=${CHECK_TIMEOUT:-600}

# check_tools <check>: fails when a tool of the check is missing
check_tools() {
    case $1 in
        lint) command -v verilator && command -v slang ;;
        elab) command -v yosys && yosys -p 'help read_slang' ;;
    esac > /dev/null 2>&1
}

# run_check <dir> <check>: prints the exit status of the make target
run_check() {
    if ! check_tools "$2"; then
        echo "mutants: a tool of check/$2 is missing" > "$1/check.log"
        echo no-tool
        return
    fi
    (cd "$1" && timeout "$CHECK_TIMEOUT" make -k "$2") > "$1/check.log" 2>&1
    echo $?
}

# span <file> <line>: first and last line of the statement on the line,
# which is the begin-end block it opens when it opens one. Verilator places
# a warning about a changed loop bound on the loop body.
span() {
    awk -v from="$2" '
        { sub(/\/\/.*/, "") }
        NR == from {
            depth = gsub(/(^|[^A-Za-z0-9_$])begin([^A-Za-z0-9_$]|$)/, "&")
            if (depth == 0) { print from, from; exit }
            next
        }
        NR > from {
            depth += gsub(/(^|[^A-Za-z0-9_$])begin([^A-Za-z0-9_$]|$)/, "&")
            depth -= gsub(/(^|[^A-Za-z0-9_$])end([^A-Za-z0-9_$]|$)/, "&")
            if (depth <= 0) { print from, NR; exit }
        }
        END { if (depth > 0) print from, NR }' "$1"
}

# lint_findings <log> <file> <first> <last>: warnings of Verilator and slang
# placed between the two lines of the file
lint_findings() {
    sed -n -E \
        -e 's/^%Warning-[A-Z0-9_]+: ([^:]+):([0-9]+):.*/\1 \2/p' \
        -e 's/^([^ :]+):([0-9]+):[0-9]+: (warning|error): .*\[-W[a-z0-9-]+\]$/\1 \2/p' "$1" |
        awk -v file="$2" -v first="$3" -v last="$4" '$1 == file && $2 >= first && $2 <= last' |
        grep -c .
}

# judge_check <dir> <check> <file> <line>: the result of a check on a mutant
judge_check() {
    local dir=$1 check=$2 file=$3 line=$4 rc log first last findings
    rc=$(run_check "$dir" "$check")
    log=$dir/check.log
    case $rc in
        0)       echo survived; return ;;
        124)     echo timeout; return ;;
        no-tool) echo no-result; return ;;
    esac
    if [[ $rc -gt 128 ]] || grep -q -E 'Internal Error|Segmentation fault|core dumped|Aborted' "$log"; then
        echo no-result
        return
    fi
    case $check in
        lint)
            read -r first last <<< "$(span "$dir/$file" "$line")"
            findings=$(lint_findings "$log" "$file" "$first" "$last")
            if [[ $findings -gt 0 ]]; then
                echo killed
            elif grep -v 'Exiting due to' "$log" | grep -q -E '^%Error|: error: [^[]*$'; then
                echo build-error
            else
                echo no-result
            fi ;;
        elab)
            if [[ -f $dir/build/elab/check.log ]]; then
                findings=$(( $(grep -c . "$dir/build/elab/latches.log" 2> /dev/null) +
                    $(grep -c -E 'found logic loop|is used but has no driver|multiple conflicting drivers' \
                        "$dir/build/elab/check.log") ))
            else
                findings=0
            fi
            if [[ $findings -gt 0 ]]; then
                echo killed
            elif grep -q '^ERROR' "$dir/build/elab/elab.log" 2> /dev/null; then
                echo build-error
            else
                echo no-result
            fi ;;
    esac
}

# prune <dir>: objects and precompiled headers go once a copy has run, the
# logs stay
prune() {
    find "$1" \( -name '*.o' -o -name '*.a' -o -name '*.gch' \) -delete
}

selected() {
    [[ -z $UNITS ]] || [[ " $UNITS " == *" $1 "* ]]
}

slug() {
    tr -c 'A-Za-z0-9_-' '_' <<< "$1"
}

# locate <file> <line> <old>: the line of the committed file that holds the
# old text, the one nearest the drawn line when there are several
locate() {
    git show "HEAD:$1" 2> /dev/null |
        OLD=$3 awk -v drawn="$2" '
            { sub(/[[:space:]]+$/, "") }
            $0 == ENVIRON["OLD"] {
                distance = NR > drawn ? NR - drawn : drawn - NR
                if (best == "" || distance < best) { best = distance; found = NR; tie = 0 }
                else if (distance == best) { tie = 1 }
            }
            END { if (found != "" && !tie) print found; else if (tie) print "tie" }'
}

# wait_slot: blocks until fewer than JOBS runs are in flight
wait_slot() {
    while [[ $(jobs -rp | wc -l) -ge $JOBS ]]; do
        wait -n
    done
}

# baseline <test> [jobs]
baseline() {
    local dir=$WORK/baseline-$(slug "$1") start=$SECONDS status
    copy_tree "$dir" "$1"
    if [[ $1 == check/* ]]; then
        status=$(run_check "$dir" "${1#check/}")
        case $status in
            0)        status=ok ;;
            124)      status=timeout ;;
            [0-9]*)   status=exit-$status ;;
        esac
    else
        status=$(run_test "$dir" "$1" "${2:-1}")
    fi
    printf '%s\t%s\n' "$status" $((SECONDS - start)) > "$RESULTS/baseline-$(slug "$1")"
    prune "$dir"
}

# mutant <id> <file> <line> <new> <test>
mutant() {
    local id=$1 file=$2 line=$3 new=$4 test=$5 dir=$WORK/$1 start=$SECONDS result
    copy_tree "$dir" "$test"
    NEW=$new awk -v n="$line" 'NR == n { print ENVIRON["NEW"]; next } { print }' \
        "$dir/$file" > "$dir/$file.mutant" && mv "$dir/$file.mutant" "$dir/$file"
    if [[ $test == check/* ]]; then
        result=$(judge_check "$dir" "${test#check/}" "$file" "$line")
    else
        case "$(run_test "$dir" "$test")" in
            ok)                                result=survived ;;
            build-error)                       result=build-error ;;
            timeout)                           result=timeout ;;
            failed | no-closing-line | exit-* | assertion) result=killed ;;
            *)                                 result=no-result ;;
        esac
    fi
    printf '%s\t%s\n' "$result" $((SECONDS - start)) > "$RESULTS/$id"
    prune "$dir"
}

# proof <sby file> [task]: an equivalence proof of dv/mutants/proofs, run
# in a copy of the committed tree like the mutants
proof() {
    local file=$1 task=${2:-} name=${1%.sby}${2:+_$2} start=$SECONDS result
    (cd "$PROOF_TREE/dv/mutants/proofs" &&
        timeout "$PROOF_TIMEOUT" sby -f -d "$ROOT/$WORK/proofs/$name" "$file" $task) \
        > "$WORK/proofs/$name.out" 2>&1
    result=$(sed -n 's/.*DONE (\([A-Z]*\), rc=.*/\1/p' "$WORK/proofs/$name/logfile.txt" 2> /dev/null | tail -n 1)
    printf '%s\t%s\n' "${result:-NONE}" $((SECONDS - start)) > "$RESULTS/proof-$name"
}

# ----------------------------------------------------------------------------
# Rows
# ----------------------------------------------------------------------------

ids=()
declare -A unit_of=() class_of=() test_of=() file_of=() line_of=() new_of=() found_of=()
while IFS=$'\t' read -r id unit file line class operator old new test; do
    [[ -z $id || $id == '#'* || $id == id ]] && continue
    selected "$unit" || continue
    [[ -z $ROWS || " $ROWS " == *" $id "* ]] || continue
    if [[ " $SKIP " == *" $id "* ]]; then
        echo "mutants: $id skipped, see dv/mutants/ci_skip.txt"
        continue
    fi
    if [[ $test == check/* && " $CHECKS " != *" ${test#check/} "* ]]; then
        echo "mutants: $id names $test, and the checks are ${CHECKS// /, }" >&2
        exit 1
    fi
    ids+=("$id")
    unit_of[$id]=$unit
    class_of[$id]=$class
    test_of[$id]=$test
    file_of[$id]=$file
    line_of[$id]=$line
    new_of[$id]=$new
    found_of[$id]=$(locate "$file" "$line" "$old")
done < "$TABLE"
if [[ ${#ids[@]} -eq 0 ]]; then
    echo "mutants: no row selected by MUTANT_UNITS=\"$UNITS\"" >&2
    exit 1
fi

# ----------------------------------------------------------------------------
# Waivers and their proofs
# ----------------------------------------------------------------------------

# The reason of an equivalent row names its proof as "Command: sby -f
# FILE.sby [TASK].", and that proof runs with the rows it covers.
declare -A waiver=() seen_proof=()
waived=0
proofs=()
if [[ -f $WAIVERS ]]; then
    while IFS=$'\t' read -r id kind reason; do
        [[ -z $id || $id == '#'* || $id == id ]] && continue
        if [[ $kind != equivalent && $kind != waived ]] || [[ -z $reason ]]; then
            echo "mutants: waiver of $id needs the kind equivalent or waived and a reason" >&2
            exit 1
        fi
        waiver[$id]=$kind
        [[ $kind == waived ]] && waived=$((waived + 1))
        [[ $kind == equivalent && -n ${unit_of[$id]:-} ]] || continue
        command=$(sed -n -E 's/.*Command: sby -f ([A-Za-z0-9_]+\.sby)( [A-Za-z0-9_]+)?\..*/\1\2/p' <<< "$reason")
        if [[ -z $command ]]; then
            echo "mutants: equivalent row $id names no proof command" >&2
            exit 1
        fi
        [[ -n ${seen_proof[$command]:-} ]] && continue
        seen_proof[$command]=1
        proofs+=("$command")
    done < "$WAIVERS"
fi

# ----------------------------------------------------------------------------
# Baselines and mutants
# ----------------------------------------------------------------------------

# A kill only counts when the same test passes on the unmodified sources.
# The first top-level baseline is built alone on every job, so the objects
# of the large build are cached before the mutants that share them build.
tests=()
declare -A seen_test=()
for id in "${ids[@]}"; do
    test=${test_of[$id]}
    [[ -n ${seen_test[$test]:-} ]] && continue
    seen_test[$test]=1
    tests+=("$test")
done

started=$SECONDS
first=""
for test in "${tests[@]}"; do
    if [[ $test == hld_tb* ]]; then
        first=$test
        baseline "$test" "$JOBS"
        break
    fi
done

rm -rf "$WORK/proofs"
if [[ ${#proofs[@]} -gt 0 ]]; then
    mkdir -p "$WORK/proofs"
    PROOF_TREE=$WORK/proofs/tree
    copy_tree "$PROOF_TREE" proofs
fi
for command in "${proofs[@]}"; do
    wait_slot
    # shellcheck disable=SC2086
    proof $command &
done
for test in "${tests[@]}"; do
    [[ $test == "$first" ]] && continue
    wait_slot
    baseline "$test" &
done
for id in "${ids[@]}"; do
    [[ ${found_of[$id]} =~ ^[0-9]+$ ]] || continue
    wait_slot
    mutant "$id" "${file_of[$id]}" "${found_of[$id]}" "${new_of[$id]}" "${test_of[$id]}" &
done
wait

for test in "${tests[@]}"; do
    read -r status seconds < "$RESULTS/baseline-$(slug "$test")" || status=""
    echo "baseline  $test: ${status:-no result} (${seconds:-?} s)"
done

for id in "${ids[@]}"; do
    test=${test_of[$id]}
    read -r status seconds < "$RESULTS/baseline-$(slug "$test")" || status=""
    seconds=""
    case ${found_of[$id]} in
        "")   result=line-gone ;;
        tie)  result=ambiguous ;;
        *)    if [[ $status != ok ]]; then
                  result=no-baseline
              elif ! read -r result seconds < "$RESULTS/$id"; then
                  result=no-result
              fi ;;
    esac
    printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "${unit_of[$id]}" "${class_of[$id]}" "$test" \
        "$result" "${found_of[$id]}" "$seconds" >> "$SUMMARY"
    printf '%-5s %-8s %-8s %-40s %-12s %s\n' "$id" "${unit_of[$id]}" "${class_of[$id]}" "$test" \
        "$result" "${seconds:+$seconds s}"
done
for command in "${proofs[@]}"; do
    read -r file task <<< "$command"
    read -r result seconds < "$RESULTS/proof-${file%.sby}${task:+_$task}" || result=""
    printf 'proof %-26s %-12s %s\n' "$command" "${result:-no result}" "${seconds:+$seconds s}"
done
echo "mutants: ${#ids[@]} rows and ${#proofs[@]} proofs on $JOBS jobs in $((SECONDS - started)) s"

# ----------------------------------------------------------------------------
# Verdict
# ----------------------------------------------------------------------------

status=0
unwaived=0
for result in killed survived build-error timeout line-gone ambiguous no-baseline no-result; do
    printf '%-12s %s\n' "$result" "$(cut -f5 "$SUMMARY" | grep -cx "$result")"
done
while IFS=$'\t' read -r id unit class test result line seconds; do
    case "$result" in
        survived)
            if [[ -n ${waiver[$id]:-} ]]; then
                echo "$id survived, ${waiver[$id]}"
            else
                echo "$id survived without a new test, a proof or a waiver"
                unwaived=$((unwaived + 1))
            fi ;;
        build-error | line-gone)
            echo "$id is $result and must leave the table"
            status=1 ;;
        timeout | ambiguous | no-baseline | no-result)
            echo "$id is undecided ($result)"
            status=1 ;;
    esac
done < <(tail -n +2 "$SUMMARY")

# a proof that did not pass leaves its rows unproved
for command in "${proofs[@]}"; do
    read -r file task <<< "$command"
    read -r result seconds < "$RESULTS/proof-${file%.sby}${task:+_$task}" || result=""
    if [[ $result != PASS ]]; then
        echo "proof $command did not pass (${result:-no result}), see $WORK/proofs"
        status=1
    fi
done

if [[ $unwaived -gt 0 ]]; then
    status=1
fi
if [[ $waived -gt $MAX_WAIVED ]]; then
    echo "mutants: $waived waivers, at most $MAX_WAIVED are allowed"
    status=1
fi
echo "mutants: $(cut -f5 "$SUMMARY" | grep -cx killed) killed, $unwaived unwaived survivors, $waived waived"
exit $status
