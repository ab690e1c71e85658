#!/usr/bin/env bash
# =============================================================================
# run.sh : build and run the engine smoke test
# =============================================================================
set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=${BUILD_DIR:-$root/build/engine_smoke}
seed=${SEED:-1}
jobs=${JOBS:-3000}
limit=${TIMEOUT:-600}

fail() {
  echo "TEST engine_smoke: FAIL $1"
  exit 1
}

command -v verilator > /dev/null || fail "verilator not found"
mkdir -p "$build" || fail "cannot create $build"

# Build
if ! verilator --cc --exe --build -j 2 --assert -Wall \
    -O2 --x-assign unique --x-initial unique \
    --top-module tk_synth_engine -Mdir "$build/obj" \
    -I"$root/rtl" \
    "$root/rtl/lint/verilator.vlt" \
    "$root/rtl/tk_pkg.sv" \
    "$root/rtl/tk_gf_pkg.sv" \
    "$root/rtl/tk_synth_engine.sv" \
    "$here/tb_engine_smoke.cpp" \
    -CFLAGS "-std=c++17 -O2" \
    -o tb_engine_smoke > "$build/build.log" 2>&1; then
  tail -n 20 "$build/build.log"
  fail "build"
fi

# Run
timeout "$limit" "$build/obj/tb_engine_smoke" --seed="$seed" --jobs="$jobs" \
  +verilator+rand+reset+2 > "$build/run.log" 2>&1
status=$?
grep -v "^TEST engine_smoke:" "$build/run.log"
last=$(tail -n 1 "$build/run.log")
if [ "$status" -eq 124 ]; then
  fail "timeout after ${limit}s"
fi
case "$last" in
  "TEST engine_smoke: PASS")
    [ "$status" -eq 0 ] || fail "exit status $status"
    echo "$last"
    ;;
  "TEST engine_smoke: FAIL"*)
    echo "$last"
    exit 1
    ;;
  *)
    fail "no verdict, exit status $status"
    ;;
esac
