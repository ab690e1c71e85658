#!/bin/sh
# =============================================================================
# run_test.sh : run one testbench binary and guarantee a result line
# =============================================================================
# usage: run_test.sh NAME SECONDS LOG COMMAND...
name=$1
seconds=$2
log=$3
shift 3

mkdir -p "$(dirname "$log")"
timeout "$seconds" "$@" > "$log" 2>&1
rc=$?

last=$(tail -n 1 "$log")
case "$last" in
  "TEST $name: PASS")
    if [ "$rc" -ne 0 ]; then
      echo "TEST $name: FAIL exit code $rc after the result line" >> "$log"
    fi
    ;;
  "TEST $name: FAIL"*)
    [ "$rc" -eq 0 ] && rc=1
    ;;
  *)
    if [ "$rc" -eq 124 ]; then
      echo "TEST $name: FAIL timeout after $seconds s" >> "$log"
    else
      echo "TEST $name: FAIL no result line, exit code $rc" >> "$log"
    fi
    [ "$rc" -eq 0 ] && rc=1
    ;;
esac
grep -v '^TEST ' "$log" | grep -E '^(LATENCY|RATE|DECODE|[a-z_0-9]+: )' || true
tail -n 1 "$log"
exit $rc
