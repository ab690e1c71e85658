#!/usr/bin/env bash
# =============================================================================
# run.sh : build and run the register unit test in three builds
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

for variant in enc1_era1 enc0_era1 enc1_era0; do
  encoder=${variant:3:1}
  erasure=${variant:8:1}
  obj=$build/obj_$variant

  # Build
  if ! verilator --cc --exe --build -j 2 --assert -Wall --x-assign unique --x-initial unique \
      -O2 --top-module tb_regs -GENCODER_EN=$encoder -GERASURE_EN=$erasure -Mdir "$obj" \
      -I"$root/rtl" \
      -CFLAGS "-std=c++17 -O2 -I$root/sw -I$root/dv/model" \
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
      "$root/dv/model/tk_model.cpp" \
      -o tb_regs > "$build/build_$variant.log" 2>&1; then
    tail -n 20 "$build/build_$variant.log"
    fail "build $variant"
  fi

  # Run
  log=$build/run_$variant.log
  timeout "$limit" "$obj/tb_regs" +seed="$seed" \
    +verilator+rand+reset+2 +verilator+seed+"$seed" > "$log" 2>&1
  status=$?
  grep -v "^TEST regs_unit:" "$log"
  verdict=$(grep "^TEST regs_unit:" "$log" | tail -n 1)
  if [ "$status" -eq 124 ]; then
    fail "timeout after ${limit}s in build $variant"
  fi
  case "$verdict" in
    "TEST regs_unit: PASS")
      [ "$status" -eq 0 ] || fail "exit status $status in build $variant"
      ;;
    "TEST regs_unit: FAIL"*)
      echo "$verdict (build $variant)"
      exit 1
      ;;
    *)
      fail "no verdict, exit status $status in build $variant"
      ;;
  esac
done

echo "TEST regs_unit: PASS"
