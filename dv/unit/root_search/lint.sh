#!/usr/bin/env bash
# =============================================================================
# lint.sh : lint the root search and evaluator
# =============================================================================
set -u

root="$(cd "$(dirname "$0")/../../.." && pwd)"
status=0

# Package parameters unused by one unit, and the reset in assertion disable
# clauses, are waived because both come from the shared files.
for unit in tk_root_search tk_error_eval; do
  sources=("${root}/rtl/tk_pkg.sv" "${root}/rtl/tk_gf_pkg.sv")
  if [[ ${unit} == tk_error_eval ]]; then
    sources+=("${root}/rtl/tk_errata_locator.sv" "${root}/rtl/tk_errata_values.sv")
  fi
  sources+=("${root}/rtl/${unit}.sv")
  verilator --lint-only --quiet -Wall --assert -Wno-UNUSEDPARAM -Wno-SYNCASYNCNET \
    -I"${root}/rtl" --top-module "${unit}" "${sources[@]}" || status=1
  slang --quiet -I"${root}/rtl" --top "${unit}" "${sources[@]}" || status=1
done

if [[ ${status} -eq 0 ]]; then
  echo "TEST root_search_lint: PASS"
else
  echo "TEST root_search_lint: FAIL lint findings"
fi
exit ${status}
