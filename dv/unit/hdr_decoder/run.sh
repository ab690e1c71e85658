#!/usr/bin/env bash
# =============================================================================
# run.sh : build and run the header decoder unit test
# =============================================================================
set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=${BUILD_DIR:-$root/build/unit/hdr_decoder}
seed=${SEED:-1}
limit=${TIMEOUT:-300}

fail() {
  echo "TEST hdr_decoder: FAIL $1"
  exit 1
}

command -v verilator > /dev/null || fail "verilator not found"
command -v python3 > /dev/null || fail "python3 not found"
[ -f "$root/rtl/tk_hdr_decoder.f" ] || fail "rtl/tk_hdr_decoder.f not found"
mkdir -p "$build" || fail "cannot create $build"
cd "$root" || fail "cannot enter $root"

# $1 erasure build (0 or 1)
build_tb() {
  verilator --cc --exe --build -j 2 --assert -Wall -Wno-fatal \
    -O2 --x-assign unique --x-initial unique \
    --top-module tb_hdr_decoder -GERASURE_EN="$1" -Mdir "$build/obj_era$1" \
    -f rtl/tk_hdr_decoder.f \
    rtl/lint/verilator.vlt \
    "$here/tb_hdr_decoder.sv" \
    "$here/tb_hdr_decoder.cpp" \
    "$root/dv/model/tk_model.cpp" \
    -CFLAGS "-std=c++17 -O1 -I$root/dv/model" \
    -o tb_hdr_decoder > "$build/build_era$1.log" 2>&1
}

# Cases and both builds at once, the case generation being the longest
python3 "$here/gen_cases.py" --seed "$seed" --out "$build/cases.txt" > "$build/gen.log" 2>&1 &
gen_pid=$!
build_tb 1 &
build1_pid=$!
build_tb 0 &
build0_pid=$!

wait "$build1_pid"
build1=$?
wait "$build0_pid"
build0=$?
wait "$gen_pid"
gen=$?

cat "$build/gen.log"
[ "$gen" -eq 0 ] || fail "case generation"
for erasure in 1 0; do
  status=$build1
  [ "$erasure" -eq 0 ] && status=$build0
  if [ "$status" -ne 0 ]; then
    tail -n 20 "$build/build_era$erasure.log"
    fail "build, erasure build $erasure"
  fi
done

# $1 erasure build
run_tb() {
  local log="$build/run_era$1.log"
  timeout "$limit" "$build/obj_era$1/tb_hdr_decoder" +cases="$build/cases.txt" +seed="$seed" \
    +verilator+rand+reset+2 +verilator+seed+"$seed" > "$log" 2>&1
  local status=$?
  echo "erasure build $1:"
  grep -v "^TEST hdr_decoder:" "$log"
  local verdict
  verdict=$(grep "^TEST hdr_decoder:" "$log" | tail -n 1)
  if [ "$status" -eq 124 ]; then
    fail "erasure build $1, time-out after ${limit}s"
  fi
  case "$verdict" in
    "TEST hdr_decoder: PASS")
      [ "$status" -eq 0 ] || fail "erasure build $1, exit status $status"
      ;;
    "TEST hdr_decoder: FAIL"*)
      echo "${verdict} (erasure build $1)"
      return 1
      ;;
    *)
      fail "erasure build $1, no verdict, exit status $status"
      ;;
  esac
}

result=0
run_tb 1 || result=1
run_tb 0 || result=1
[ "$result" -eq 0 ] || fail "see the mismatches above"
echo "TEST hdr_decoder: PASS"
