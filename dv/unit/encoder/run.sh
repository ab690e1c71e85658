#!/usr/bin/env bash
# =============================================================================
# run.sh : build and run the encoder unit test
# =============================================================================
set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=${BUILD_DIR:-$root/build/encoder_smoke}
seed=${SEED:-1}
rounds=${ROUNDS:-3}
limit=${TIMEOUT:-900}

fail() {
  echo "TEST encoder_smoke: FAIL $1"
  exit 1
}

command -v verilator > /dev/null || fail "verilator not found"
mkdir -p "$build" || fail "cannot create $build"

# Build
if ! verilator --cc --exe --build -j 2 --assert -Wall --x-assign unique --x-initial unique \
    -O2 --top-module tk_encoder -Mdir "$build/obj" \
    -I"$root/rtl" \
    -CFLAGS "-std=c++17 -O2" \
    "$root/rtl/lint/verilator.vlt" \
    "$root/rtl/tk_pkg.sv" \
    "$root/rtl/tk_gf_pkg.sv" \
    "$root/rtl/tk_enc_pkg.sv" \
    "$root/rtl/tk_fifo.sv" \
    "$root/rtl/tk_enc_intake.sv" \
    "$root/rtl/tk_enc_lookahead.sv" \
    "$root/rtl/tk_enc_plan.sv" \
    "$root/rtl/tk_enc_lfsr.sv" \
    "$root/rtl/tk_encoder.sv" \
    "$here/tb_encoder.cpp" \
    -o tb_encoder > "$build/build.log" 2>&1; then
  tail -n 20 "$build/build.log"
  fail "build"
fi

# Run
timeout "$limit" "$build/obj/tb_encoder" +seed="$seed" +rounds="$rounds" \
  +verilator+rand+reset+2 +verilator+seed+"$seed" > "$build/run.log" 2>&1
status=$?
grep -v "^TEST encoder_smoke:" "$build/run.log"
verdict=$(grep "^TEST encoder_smoke:" "$build/run.log" | tail -n 1)
if [ "$status" -eq 124 ]; then
  fail "timeout after ${limit}s"
fi
case "$verdict" in
  "TEST encoder_smoke: PASS")
    [ "$status" -eq 0 ] || fail "exit status $status"
    echo "$verdict"
    ;;
  "TEST encoder_smoke: FAIL"*)
    echo "$verdict"
    exit 1
    ;;
  *)
    fail "no verdict, exit status $status"
    ;;
esac
