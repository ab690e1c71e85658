#!/usr/bin/env bash
# =============================================================================
# run.sh : build and run the frame tracker testbench
# =============================================================================
set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=${BUILD_DIR:-$root/build/tracker}
mkdir -p "$build"
failed=""

# One and three engines
for engines in 1 3; do
  obj="$build/obj_ne$engines"
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 2 \
      -I"$root/rtl" -Mdir "$obj" --top-module tb_tracker -GNE="$engines" \
      "$root/rtl/tk_pkg.sv" "$root/rtl/tk_fifo.sv" "$root/rtl/macros/fakeram7_256x256.sv" \
      "$root/rtl/tk_ram_1p.sv" "$root/rtl/tk_trial_job.sv" "$root/rtl/tk_frame_tracker.sv" \
      "$here/tb_tracker.sv" -o tb > "$build/build_ne$engines.log" 2>&1; then
    echo "TEST tracker: FAIL build"
    exit 1
  fi
  timeout 600 "$obj/tb" +verilator+rand+reset+2 > "$build/run_ne$engines.log" 2>&1
  grep -q "^TEST tracker_ne$engines: PASS" "$build/run_ne$engines.log" || failed="$failed ne$engines"
done

if [ -n "$failed" ]; then
  echo "TEST tracker: FAIL$failed"
  exit 1
fi
echo "TEST tracker: PASS"
