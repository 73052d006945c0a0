#!/usr/bin/env bash
# ============================================================================
# run_coverage.sh : test suite with coverage counters and report
# ============================================================================

# The suite of run_tests.sh runs once, built with coverage, so its result
# stands for "make test" as well. Arguments select runners as there.

set -uo pipefail

OUT=${HLD_COVERAGE_OUT:-build/coverage}

# the counters slow the longest engine tests past the plain limit of 600 s
export RUN_TIMEOUT=${RUN_TIMEOUT:-1200}
EXCLUSIONS=dv/coverage/exclusions.tsv
start=$(date +%s)

rm -rf "$OUT"
mkdir -p "$OUT/data"

# ----------------------------------------------------------------------------
# Test suite
# ----------------------------------------------------------------------------
export HLD_COVERAGE=1 HLD_COVERAGE_DIR=$OUT/data TEST_LOG_DIR=$OUT/test HLD_TB_BUILD=$OUT/tb
if [[ $# -eq 0 ]]; then
    make --no-print-directory test
else
    bash scripts/run_tests.sh "$@"
fi
tests=$?

# ----------------------------------------------------------------------------
# Merge and report
# ----------------------------------------------------------------------------
report=1
if ! compgen -G "$OUT/data/*.dat" > /dev/null; then
    echo "coverage: no coverage data under $OUT/data"
elif ! verilator_coverage --write "$OUT/merged.dat" "$OUT"/data/*.dat > "$OUT/merge.log" 2>&1; then
    echo "coverage: verilator_coverage could not merge, see $OUT/merge.log"
else
    python3 scripts/coverage_report.py --data "$OUT/merged.dat" --exclusions "$EXCLUSIONS" \
        --harness "$OUT/tb/covers.txt" --plan doc/verification.rst --out "$OUT"
    report=$?

    # runs without counters
    # The target runs of dv/tb/long_runs.txt take a build without counters,
    # so their points are left out of the figures above. Their harness cover
    # points still count, because every run prints its own.
    {
        echo
        if [[ -s $OUT/tb/plain_runs.txt ]]; then
            echo "Top-level runs built without coverage counters, every other run counted:"
            sed 's/^/  /' "$OUT/tb/plain_runs.txt"
        else
            echo "Every run was built with coverage counters."
        fi
    } | tee -a "$OUT/report.txt"
fi

echo "coverage: $(( $(date +%s) - start )) s with JOBS=${JOBS:-$(nproc)}"
if [[ $tests -ne 0 ]]; then
    echo "coverage: FAIL, the test suite failed"
    exit 1
fi
exit $report
