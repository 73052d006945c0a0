#!/usr/bin/env bash
# ============================================================================
# run_mutants.sh : run every drawn mutant against its test
# ============================================================================

set -uo pipefail

ROOT=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)
TABLE=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
WAIVERS=${MUTANT_WAIVERS:-dv/mutants/waivers.tsv}
UNITS=${MUTANT_UNITS:-}
WORK=build/mutants
SUMMARY=$WORK/summary.tsv
MAX_WAIVED=2

if [[ ! -f $TABLE ]]; then
    echo "mutants: $TABLE does not exist, the table has not been drawn" >&2
    exit 1
fi
mkdir -p "$WORK"
printf 'id\tunit\tclass\ttest\tresult\n' > "$SUMMARY"

# ----------------------------------------------------------------------------
# Tree copies and runs
# ----------------------------------------------------------------------------

# copy_tree <dir>
# The copy is taken from the committed tree, so work in progress in the
# checkout never leaks into a mutant run.
copy_tree() {
    rm -rf "$1"
    mkdir -p "$1"
    git archive HEAD rtl dv sw | tar -x -C "$1"
}

# run_test <dir> <test>: prints the runner status of results.tsv
run_test() {
    (cd "$1" && bash "$ROOT/scripts/run_tests.sh" "$2") > "$1/run_tests.log" 2>&1
    cut -f4 "$1/build/test/results.tsv" 2>/dev/null | head -n 1
}

selected() {
    [[ -z $UNITS ]] || [[ " $UNITS " == *" $1 "* ]]
}

# ----------------------------------------------------------------------------
# Baselines
# ----------------------------------------------------------------------------

# A kill only counts when the same test passes on the unmodified sources.
declare -A baseline=()
while IFS=$'\t' read -r id unit file line class operator old new test; do
    [[ -z $id || $id == '#'* || $id == id ]] && continue
    selected "$unit" || continue
    [[ -n ${baseline[$test]:-} ]] && continue
    dir=$WORK/baseline-$(tr -c 'A-Za-z0-9_-' '_' <<< "$test")
    copy_tree "$dir"
    baseline[$test]=$(run_test "$dir" "$test")
    echo "baseline  $test: ${baseline[$test]:-no result}"
done < "$TABLE"

# ----------------------------------------------------------------------------
# Mutants
# ----------------------------------------------------------------------------

while IFS=$'\t' read -r id unit file line class operator old new test; do
    [[ -z $id || $id == '#'* || $id == id ]] && continue
    selected "$unit" || continue
    dir=$WORK/$id
    copy_tree "$dir"

    if [[ "$(sed -n "${line}p" "$dir/$file" | sed 's/[[:space:]]*$//')" != "$old" ]]; then
        result=line-gone
    elif [[ ${baseline[$test]:-} != ok ]]; then
        result=no-baseline
    else
        NEW=$new awk -v n="$line" 'NR == n { print ENVIRON["NEW"]; next } { print }' \
            "$dir/$file" > "$dir/$file.mutant" && mv "$dir/$file.mutant" "$dir/$file"
        case "$(run_test "$dir" "$test")" in
            ok)                             result=survived ;;
            build-error)                    result=build-error ;;
            timeout)                        result=timeout ;;
            failed | no-closing-line | exit-*) result=killed ;;
            *)                              result=no-result ;;
        esac
    fi
    printf '%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$class" "$test" "$result" >> "$SUMMARY"
    printf '%-5s %-10s %-8s %-24s %s\n' "$id" "$unit" "$class" "$test" "$result"
done < "$TABLE"

# ----------------------------------------------------------------------------
# Waivers and verdict
# ----------------------------------------------------------------------------

declare -A waiver=()
waived=0
if [[ -f $WAIVERS ]]; then
    while IFS=$'\t' read -r id kind reason; do
        [[ -z $id || $id == '#'* || $id == id ]] && continue
        if [[ $kind != equivalent && $kind != waived ]] || [[ -z $reason ]]; then
            echo "mutants: waiver of $id needs the kind equivalent or waived and a reason" >&2
            exit 1
        fi
        waiver[$id]=$kind
        [[ $kind == waived ]] && waived=$((waived + 1))
    done < "$WAIVERS"
fi

status=0
unwaived=0
for result in killed survived build-error timeout line-gone no-baseline no-result; do
    printf '%-12s %s\n' "$result" "$(cut -f5 "$SUMMARY" | grep -cx "$result")"
done
while IFS=$'\t' read -r id unit class test result; do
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
        timeout | no-baseline | no-result)
            echo "$id is undecided ($result)"
            status=1 ;;
    esac
done < <(tail -n +2 "$SUMMARY")

if [[ $unwaived -gt 0 ]]; then
    status=1
fi
if [[ $waived -gt $MAX_WAIVED ]]; then
    echo "mutants: $waived waivers, at most $MAX_WAIVED are allowed"
    status=1
fi
echo "mutants: $(grep -c $'\tkilled$' "$SUMMARY") killed, $unwaived unwaived survivors, $waived waived"
exit $status
