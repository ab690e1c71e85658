#!/usr/bin/env bash
# =============================================================================
# run_test.sh : run one test, record its verdict
# =============================================================================
# Usage: dv/run_test.sh NAME TIMEOUT_SECONDS COMMAND...
# The verdict is the command's last "TEST <name>: PASS|FAIL" line. No such
# line, a nonzero exit or a time-out is a failure. A failure of a test listed
# in dv/known_issues.txt is recorded as KNOWN and does not fail the run.
# The wall time in seconds goes to NAME.time beside the verdict.
set -u
name=$1
limit=$2
shift 2
root=$(cd "$(dirname "$0")/.." && pwd)
results=${RESULTS_DIR:-$root/build/results}
mkdir -p "$results"
log=$results/$name.log

start=$(date +%s)
timeout --kill-after=10 "$limit" "$@" >"$log" 2>&1
status=$?
echo "$(( $(date +%s) - start )) $name" > "$results/$name.time"
line=$(grep -E '^TEST [^ ]+: (PASS|FAIL)' "$log" | tail -n 1)

verdict=FAIL
reason=""
if [ "$status" -eq 124 ] || [ "$status" -eq 137 ]; then
  reason="time-out after ${limit} s"
elif [ -z "$line" ]; then
  reason="no verdict line (exit $status)"
elif [ "$status" -ne 0 ]; then
  reason="exit $status: $line"
elif [[ "$line" == *": PASS"* ]]; then
  verdict=PASS
else
  reason="$line"
fi

if [ "$verdict" = FAIL ] && grep -qE "^$name([[:space:]]|$)" "$root/dv/known_issues.txt" 2>/dev/null; then
  verdict=KNOWN
fi

echo "$verdict $name $reason" | tee "$results/$name.result"
[ "$verdict" != FAIL ]
