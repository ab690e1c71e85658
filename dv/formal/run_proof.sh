#!/usr/bin/env bash
# =============================================================================
# run_proof.sh : one proof task, with its verdict line
# =============================================================================
# Usage: dv/formal/run_proof.sh NAME SBY_FILE TASK WORK_DIR
# PASS needs the solver's own DONE (PASS) line. A failed, unknown or
# unfinished task, an error or a missing line is a failure.
set -u
name=$1
sby_file=$2
task=$3
work=$4

cd "$(dirname "$0")"
rm -rf "$work"
start=$(date +%s)
TMPDIR=/tmp sby -f "$sby_file" "$task" -d "$work" > "$work.log" 2>&1
status=$?
seconds=$(( $(date +%s) - start ))

grep -E "summary:|DONE" "$work.log" | sed 's/^SBY [0-9:]* \[[^]]*\] //'
echo "proof time ${seconds} s"
if [ "$status" -eq 0 ] && grep -q "DONE (PASS, rc=0)" "$work.log"; then
  echo "TEST $name: PASS"
else
  echo "TEST $name: FAIL sby exit $status, see $work.log"
fi
