#!/usr/bin/env bash
# =============================================================================
# run.sh : build and run the egress smoke test
# =============================================================================
set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=${BUILD_DIR:-$root/build/egress_smoke}
seed=${SEED:-1}
limit=${TIMEOUT:-600}

fail() {
  echo "TEST egress_smoke: FAIL $1"
  exit 1
}

command -v verilator > /dev/null || fail "verilator not found"
command -v python3 > /dev/null || fail "python3 not found"
mkdir -p "$build" || fail "cannot create $build"

# Vectors
python3 "$here/gen_vectors.py" --out "$build/vectors" --seed "$seed" \
  > "$build/vectors.log" 2>&1 || fail "vector generation"

# Build
if ! verilator --binary --timing -j 2 --assert -Wall --timescale 1ns/1ps \
    -O2 --x-assign unique --x-initial unique \
    --top-module tb_egress -Mdir "$build/obj" \
    -I"$root/rtl" \
    "$here/waivers.vlt" \
    "$root/rtl/tk_pkg.sv" \
    "$root/rtl/tk_egress_erasure.sv" \
    "$root/rtl/tk_egress_pack.sv" \
    "$root/rtl/tk_egress.sv" \
    "$here/tb_egress.sv" \
    -o tb_egress > "$build/build.log" 2>&1; then
  tail -n 20 "$build/build.log"
  fail "build"
fi

# Run
timeout "$limit" "$build/obj/tb_egress" +vectors="$build/vectors" +seed="$seed" \
  +verilator+rand+reset+2 > "$build/run.log" 2>&1
status=$?
grep -v "^TEST egress_smoke:" "$build/run.log"
verdict=$(grep "^TEST egress_smoke:" "$build/run.log" | tail -n 1)
if [ "$status" -eq 124 ]; then
  fail "timeout after ${limit}s"
fi
case "$verdict" in
  "TEST egress_smoke: PASS")
    [ "$status" -eq 0 ] || fail "exit status $status"
    echo "$verdict"
    ;;
  "TEST egress_smoke: FAIL"*)
    echo "$verdict"
    exit 1
    ;;
  *)
    fail "no verdict, exit status $status"
    ;;
esac
