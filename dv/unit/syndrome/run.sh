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

# $1 erasure build (0 or 1)
build_tb() {
  verilator --cc --exe --build -j 2 --assert -Wall \
    -O2 --x-assign unique --x-initial unique \
    --top-module tk_syndrome_tb -GERASURE_EN="$1" -Mdir "$build/obj_era$1" \
    -I"$root/rtl" \
    "$here/waivers.vlt" \
    "$root/rtl/tk_pkg.sv" \
    "$root/rtl/tk_gf_pkg.sv" \
    "$root/rtl/macros/fakeram7_256x256.sv" \
    "$root/rtl/macros/fakeram7_256x32.sv" \
    "$root/rtl/tk_ram_1p.sv" \
    "$root/rtl/tk_erasure_capture.sv" \
    "$root/rtl/tk_erasure.sv" \
    "$root/rtl/tk_trial_select.sv" \
    "$root/rtl/tk_syndrome.sv" \
    "$root/rtl/tk_ctx_store.sv" \
    "$here/tk_syndrome_tb.sv" \
    "$here/tk_syndrome_tb.cpp" \
    "$root/dv/model/tk_model.cpp" \
    -CFLAGS "-std=c++17 -O1 -I$root/dv/model" \
    -o tk_syndrome_tb > "$build/build_era$1.log" 2>&1
}

# $1 erasure build, $2 frames
run_tb() {
  local log="$build/run_era$1.log"
  timeout "$limit" "$build/obj_era$1/tk_syndrome_tb" --seed="$seed" --frames="$2" \
    --erasures="$1" +verilator+rand+reset+2 > "$log" 2>&1
  local status=$?
  echo "erasure build $1:"
  grep -v "^TEST syndrome:" "$log"
  local last
  last=$(tail -n 1 "$log")
  if [ "$status" -eq 124 ]; then
    fail "erasure build $1, timeout after ${limit}s"
  fi
  case "$last" in
    "TEST syndrome: PASS")
      [ "$status" -eq 0 ] || fail "erasure build $1, exit status $status"
      ;;
    "TEST syndrome: FAIL"*)
      fail "erasure build $1, ${last#TEST syndrome: FAIL }"
      ;;
    *)
      fail "erasure build $1, no verdict, exit status $status"
      ;;
  esac
}

for erasure in 1 0; do
  if ! build_tb "$erasure"; then
    tail -n 20 "$build/build_era$erasure.log"
    fail "build, erasure build $erasure"
  fi
done

run_tb 1 "$frames"
run_tb 0 $((frames / 3))
echo "TEST syndrome: PASS"
