#!/usr/bin/env bash
# ============================================================================
# run_formal.sh : run the SymbiYosys proofs and list their results
# ============================================================================

set -uo pipefail

JOBS=${JOBS:-2}
OUT=${FORMAL_OUT:-build/formal}
PROOFS=${FORMAL_PROOFS:-"cfr sched dpd stream axil counter"}

for tool in sby yosys yosys-smtbmc yosys-abc yices-smt2; do
    if ! command -v "$tool" > /dev/null; then
        echo "formal: $tool not found" >&2
        exit 1
    fi
done

rm -rf "$OUT"
mkdir -p "$OUT"

# ----------------------------------------------------------------------------
# Run every task of every proof, two at a time
# ----------------------------------------------------------------------------
tasks=()
for proof in $PROOFS; do
    sby_file=dv/formal/$proof/hld_${proof}_formal.sby
    if [[ ! -f $sby_file ]]; then
        echo "formal: $sby_file missing" >&2
        exit 1
    fi
    proof_tasks=$(sby --dumptasks "$sby_file")
    if [[ -z $proof_tasks ]]; then
        echo "formal: $sby_file has no task" >&2
        exit 1
    fi
    for task in $proof_tasks; do
        tasks+=("$proof $task")
    done
done

printf '%s\n' "${tasks[@]}" | xargs -P "$JOBS" -L 1 bash -c \
    'sby -f -d "'"$OUT"'/$0_$1" "dv/formal/$0/hld_$0_formal.sby" "$1" \
        > "'"$OUT"'/$0_$1.out" 2>&1 || true'

# ----------------------------------------------------------------------------
# Results
# ----------------------------------------------------------------------------
failed=0
printf '%-8s %-16s %-8s %s\n' proof task result seconds
for entry in "${tasks[@]}"; do
    read -r proof task <<< "$entry"
    log=$OUT/${proof}_${task}/logfile.txt
    result=$(sed -n 's/.*DONE (\([A-Z]*\), rc=.*/\1/p' "$log" 2> /dev/null | tail -n 1)
    seconds=$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\))$/\1/p' "$log" 2> /dev/null | tail -n 1)
    printf '%-8s %-16s %-8s %s\n' "$proof" "$task" "${result:-NONE}" "${seconds:--}"
    [[ $result == PASS ]] || failed=1
done

if ((failed)); then
    echo "formal: failed, see $OUT"
    exit 1
fi
echo "formal: every proof passed"
