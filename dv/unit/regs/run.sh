#!/usr/bin/env bash
# =============================================================================
# run.sh : build and run the register unit test with and without the encoder
# =============================================================================
set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=${BUILD_DIR:-$root/build/regs_unit}
seed=${SEED:-1}
limit=${TIMEOUT:-600}

fail() {
  echo "TEST regs_unit: FAIL $1"
  exit 1
}

command -v verilator > /dev/null || fail "verilator not found"
mkdir -p "$build" || fail "cannot create $build"

for encoder in 1 0; do
  obj=$build/obj_enc$encoder

  # Build
  if ! verilator --cc --exe --build -j 2 --assert -Wall --x-assign unique --x-initial unique \
      -O2 --top-module tb_regs -GENCODER_EN=$encoder -Mdir "$obj" \
      -I"$root/rtl" \
      -CFLAGS "-std=c++17 -O2 -I$root/sw" \
      "$root/rtl/lint/verilator.vlt" \
      "$root/rtl/tk_pkg.sv" \
      "$root/rtl/tk_gf_pkg.sv" \
      "$root/rtl/macros/fakeram_256x128.sv" \
      "$root/rtl/tk_ram_1p.sv" \
      "$root/rtl/macros/fakeram7_256x256.sv" \
      "$root/rtl/macros/fakeram7_256x32.sv" \
      "$root/rtl/tk_gen_expand.sv" \
      "$root/rtl/tk_profile_check.sv" \
      "$root/rtl/tk_regs.sv" \
      "$root/rtl/tk_gen_table.sv" \
      "$here/tb_regs.sv" \
      "$here/tb_regs.cpp" \
      -o tb_regs > "$build/build_enc$encoder.log" 2>&1; then
    tail -n 20 "$build/build_enc$encoder.log"
    fail "build with ENCODER_EN $encoder"
  fi

  # Run
  log=$build/run_enc$encoder.log
  timeout "$limit" "$obj/tb_regs" +seed="$seed" \
    +verilator+rand+reset+2 +verilator+seed+"$seed" > "$log" 2>&1
  status=$?
  grep -v "^TEST regs_unit:" "$log"
  verdict=$(grep "^TEST regs_unit:" "$log" | tail -n 1)
  if [ "$status" -eq 124 ]; then
    fail "timeout after ${limit}s with ENCODER_EN $encoder"
  fi
  case "$verdict" in
    "TEST regs_unit: PASS")
      [ "$status" -eq 0 ] || fail "exit status $status with ENCODER_EN $encoder"
      ;;
    "TEST regs_unit: FAIL"*)
      echo "$verdict (ENCODER_EN $encoder)"
      exit 1
      ;;
    *)
      fail "no verdict, exit status $status with ENCODER_EN $encoder"
      ;;
  esac
done

echo "TEST regs_unit: PASS"
