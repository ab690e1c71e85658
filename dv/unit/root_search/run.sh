#!/usr/bin/env bash
# =============================================================================
# run.sh : build and run one root search or evaluator smoke test
# =============================================================================
# Usage: run.sh root_search|error_eval
set -u

name="${1:-}"
root="$(cd "$(dirname "$0")/../../.." && pwd)"
here="${root}/dv/unit/root_search"
build="${BUILD_DIR:-${root}/build/h5}"

case "${name}" in
  root_search) rtl="tk_root_search.sv" ;;
  error_eval)  rtl="tk_errata_locator.sv tk_errata_values.sv tk_error_eval.sv" ;;
  *)
    echo "TEST ${name:-unnamed}: FAIL unknown test"
    exit 2
    ;;
esac

fail() {
  echo "TEST ${name}: FAIL $1"
  exit 1
}

sources=()
for file in ${rtl}; do
  sources+=("${root}/rtl/${file}")
done

mkdir -p "${build}" || fail "no build folder"
log="${build}/${name}.log"

python3 "${here}/gen_cases.py" --seed "${SEED:-5}" "${build}/gen" > "${log}" 2>&1 || fail "case generation"

verilator --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
  -j 2 -I"${root}/rtl" -I"${build}/gen" --top-module "tb_${name}" -Mdir "${build}/obj_${name}" \
  "${root}/rtl/tk_pkg.sv" "${root}/rtl/tk_gf_pkg.sv" "${sources[@]}" \
  "${here}/tb_${name}.sv" >> "${log}" 2>&1 || fail "build, see ${log}"

timeout 300 "${build}/obj_${name}/Vtb_${name}" +verilator+quiet > "${build}/${name}.sim" 2>&1
status=$?
grep -v "^TEST " "${build}/${name}.sim" | grep -v "Verilog \$finish"
result="$(grep "^TEST ${name}: " "${build}/${name}.sim" | tail -n 1)"

if [[ ${status} -ne 0 ]]; then
  if [[ "${result}" == *": FAIL"* ]]; then
    echo "${result}"
    exit 1
  fi
  fail "simulator exit ${status}"
fi
[[ "${result}" == "TEST ${name}: PASS" ]] || fail "no result line"
echo "${result}"
