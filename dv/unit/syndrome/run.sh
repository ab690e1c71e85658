#!/usr/bin/env bash
# =============================================================================
# run.sh : build and run the syndrome unit test
# =============================================================================
set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=${BUILD_DIR:-$root/build/syndrome}
seed=${SEED:-1}
frames=${FRAMES:-3000}
limit=${TIMEOUT:-900}

fail() {
  echo "TEST syndrome: FAIL $1"
  exit 1
}

command -v verilator > /dev/null || fail "verilator not found"
mkdir -p "$build" || fail "cannot create $build"

# Build
if ! verilator --cc --exe --build -j 2 --assert -Wall \
    -O2 --x-assign unique --x-initial unique \
    --top-module tk_syndrome_tb -Mdir "$build/obj" \
    -I"$root/rtl" \
    "$here/waivers.vlt" \
    "$root/rtl/tk_pkg.sv" \
    "$root/rtl/tk_gf_pkg.sv" \
    "$root/rtl/macros/fakeram7_256x256.sv" \
    "$root/rtl/macros/fakeram7_256x32.sv" \
    "$root/rtl/tk_ram_1p.sv" \
    "$root/rtl/tk_syndrome.sv" \
    "$root/rtl/tk_ctx_store.sv" \
    "$here/tk_syndrome_tb.sv" \
    "$here/tk_syndrome_tb.cpp" \
    -CFLAGS "-std=c++17 -O1" \
    -o tk_syndrome_tb > "$build/build.log" 2>&1; then
  tail -n 20 "$build/build.log"
  fail "build"
fi

# Run
timeout "$limit" "$build/obj/tk_syndrome_tb" --seed="$seed" --frames="$frames" \
  +verilator+rand+reset+2 > "$build/run.log" 2>&1
status=$?
grep -v "^TEST syndrome:" "$build/run.log"
last=$(tail -n 1 "$build/run.log")
if [ "$status" -eq 124 ]; then
  fail "timeout after ${limit}s"
fi
case "$last" in
  "TEST syndrome: PASS")
    [ "$status" -eq 0 ] || fail "exit status $status"
    echo "$last"
    ;;
  "TEST syndrome: FAIL"*)
    echo "$last"
    exit 1
    ;;
  *)
    fail "no verdict, exit status $status"
    ;;
esac
