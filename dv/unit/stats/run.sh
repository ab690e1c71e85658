#!/usr/bin/env bash
# =============================================================================
# run.sh : build and run the statistics unit test
# =============================================================================
set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=${BUILD_DIR:-$root/build/stats_unit}
seed=${SEED:-1}
limit=${TIMEOUT:-600}

fail() {
  echo "TEST stats_unit: FAIL $1"
  exit 1
}

command -v verilator > /dev/null || fail "verilator not found"
mkdir -p "$build" || fail "cannot create $build"

# Build
if ! verilator --cc --exe --build -j 2 --assert -Wall --x-assign unique --x-initial unique \
    -O2 --public-flat-rw --top-module tk_stats -Mdir "$build/obj" \
    -I"$root/rtl" \
    -CFLAGS "-std=c++17 -O2" \
    "$root/rtl/lint/verilator.vlt" \
    "$root/rtl/tk_pkg.sv" \
    "$root/rtl/tk_stats.sv" \
    "$here/tb_stats.cpp" \
    -o tb_stats > "$build/build.log" 2>&1; then
  tail -n 20 "$build/build.log"
  fail "build"
fi

# Run
timeout "$limit" "$build/obj/tb_stats" +seed="$seed" \
  +verilator+rand+reset+2 +verilator+seed+"$seed" > "$build/run.log" 2>&1
status=$?
grep -v "^TEST stats_unit:" "$build/run.log"
verdict=$(grep "^TEST stats_unit:" "$build/run.log" | tail -n 1)
if [ "$status" -eq 124 ]; then
  fail "timeout after ${limit}s"
fi
case "$verdict" in
  "TEST stats_unit: PASS")
    [ "$status" -eq 0 ] || fail "exit status $status"
    echo "$verdict"
    ;;
  "TEST stats_unit: FAIL"*)
    echo "$verdict"
    exit 1
    ;;
  *)
    fail "no verdict, exit status $status"
    ;;
esac
