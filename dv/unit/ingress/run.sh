#!/bin/sh
# =============================================================================
# run.sh : build and run the ingress and frame store unit tests
# =============================================================================
set -u

root=$(cd "$(dirname "$0")/../../.." && pwd)
here="$root/dv/unit/ingress"
build=${BUILD_DIR:-$root/build/unit/ingress}
rtl="$root/rtl"
seeds=${SEEDS:-"1 2 3 4"}
failed=""

mkdir -p "$build"
build=$(cd "$build" && pwd)

# Build one testbench: name, top, then extra Verilator arguments and sources
build_tb() {
  name=$1
  top=$2
  shift 2
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 2 \
      -I"$rtl" -Mdir "$build/$name" --top-module "$top" "$@" \
      > "$build/$name.build.log" 2>&1; then
    echo "  $name: build failed, see $build/$name.build.log"
    failed="$failed $name"
    return 1
  fi
  return 0
}

# Run one binary and keep its own verdict line
run_tb() {
  test=$1
  shift
  log="$build/$test.run.log"
  timeout 600 "$@" > "$log" 2>&1
  status=$?
  verdict=$(grep '^TEST ' "$log" | tail -n 1)
  case "$verdict" in
    *": PASS")
      if [ "$status" -eq 0 ]; then
        echo "  $test: pass"
        return 0
      fi
      ;;
  esac
  echo "  $test: fail (exit $status) ${verdict:-no verdict}"
  failed="$failed $test"
  return 1
}

store_sources="$rtl/tk_pkg.sv $rtl/tk_gf_pkg.sv $rtl/macros/fakeram7_256x256.sv
  $rtl/macros/fakeram7_256x32.sv $rtl/macros/fakeram_256x128.sv $rtl/tk_ram_1p.sv
  $rtl/tk_fifo.sv $rtl/tk_frame_store.sv $rtl/tk_profile_check.sv $rtl/tk_hdr_bm.sv
  $rtl/tk_hdr_correct.sv $rtl/tk_hdr_profile.sv $rtl/tk_hdr_decoder.sv $rtl/tk_ingress_delay.sv $rtl/tk_ingress.sv $here/tb_ingress_store.sv"
wrapper_sources="$rtl/tk_pkg.sv $rtl/macros/fakeram7_256x256.sv $rtl/macros/fakeram7_256x32.sv
  $rtl/tk_ram_1p.sv $rtl/tk_fifo.sv $rtl/tk_reset_sync.sv $here/tb_wrappers.sv"

for erasure in 1 0; do
  name="ingress_store_era$erasure"
  # shellcheck disable=SC2086
  if build_tb "$name" tb_ingress_store -GERASURE_EN=$erasure $store_sources; then
    for seed in $seeds; do
      run_tb "$name.seed$seed" "$build/$name/Vtb_ingress_store" "+seed=$seed"
    done
  fi
done

# shellcheck disable=SC2086
if build_tb wrappers tb_wrappers $wrapper_sources; then
  run_tb wrappers "$build/wrappers/Vtb_wrappers"
fi

if [ -z "$failed" ]; then
  echo "TEST unit_ingress: PASS"
  exit 0
fi
echo "TEST unit_ingress: FAIL$failed"
exit 1
