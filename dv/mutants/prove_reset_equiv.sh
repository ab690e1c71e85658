#!/usr/bin/env bash
# =============================================================================
# prove_reset_equiv.sh : equivalence of a mutated unit from reset
# =============================================================================
# Usage: dv/mutants/prove_reset_equiv.sh NAME MODULE GOLD_ROOT WORK_DIR [SIZE=VALUE...]
# The gate is the tree that holds this script. SIZE=VALUE pairs reduce the
# package of both trees as the proofs do. mutants.mk passes them for the
# syndrome unit, whose two netlists alone take about 12 minutes at full size.
# PASS needs the checker's own "Networks are equivalent." line. A difference,
# an undecided run, an error, a missing tool or gold tree is a failure.
set -u
name=$1
module=$2
gold=$3
work=$4
shift 4
sizes=("$@")
gate=$(cd "$(dirname "$0")/../.." && pwd)

fail() {
  echo "TEST $name: FAIL $1"
  exit 1
}

for tool in yosys yosys-abc python3; do
  command -v $tool > /dev/null || fail "$tool not found"
done
[ -n "$gold" ] || fail "no gold tree, MUTANT_GOLD is not set"
[ -f "$gold/rtl/tk_irs.f" ] || fail "no source list in $gold"
[ "$gold" -ef "$gate" ] && fail "gold and gate are the same tree"

# Sources of the default build, package first
sources() {
  sed -e 's://.*$::' -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//' \
      -e '/^$/d' -e '/^+incdir/d' "$1/rtl/tk_irs.f" | sed "s:^:$1/:" \
    | sed "s:^$1/rtl/tk_pkg.sv\$:$2:" | tr '\n' ' '
}

# SRAM macros as black boxes
boxes=""
for file in "$gate"/rtl/macros/*.sv; do
  boxes="$boxes --blackboxed-module $(basename "$file" .sv)"
done

# Elaboration as in the syndrome proofs, without proc_prune, which takes
# minutes on a wide datapath. Assertions are compiled out.
elaborate() {
  echo "read_slang -DFORMAL -DTK_NO_SVA --no-proc --unroll-limit=200000 -I$1/rtl$boxes $(sources "$1" "$2") --top $module"
  echo "hierarchy -top $module"
  for step in clean rmdead init arst rom mux dlatch dff memwr clean; do
    echo "proc_$step"
  done
  echo "flatten"
  echo "memory_collect"
  echo "memory_map"
  echo "opt_clean"
  echo "setattr -unset init"
  echo "write_rtlil $3"
}

# Async reset as synchronous logic, then an AIG of one clock. Undefined
# constants (reads past the end of an array) are zero in both trees. A box,
# a second clock or a cell outside the AIG stops the run.
aig() {
  echo "read_rtlil $1"
  echo "async2sync"
  echo "setundef -zero"
  echo "select -assert-none c:* t:\$* %d"
  echo "opt -fast -nodffe -nosdff"
  echo "dffunmap"
  echo "techmap"
  echo "opt -fast -nodffe -nosdff"
  echo "aigmap"
  echo "opt_clean"
  echo "check -assert"
  echo "select -assert-any t:\$_DFF_P_"
  echo "select -assert-none t:\$_DFF_P_ %x:+[C] t:\$_DFF_P_ %d w:clk_i %d"
  echo "select -assert-none c:* t:\$_DFF_P_ %d t:\$_AND_ %d t:\$_NOT_ %d"
  echo "tee -o $2.stat stat"
  echo "write_aiger -zinit -symbols -map $2.map $2"
}

rm -rf "$work" "$work.log"
mkdir -p "$work"
start=$(date +%s)

# Both trees in parallel. Every flop with an async reset starts at its reset
# value, so the first clock is the one after a reset, and reset stays a free
# input after it. Flops without a reset start at zero in both trees.
for side in gold gate; do
  tree=$gold
  [ "$side" = gate ] && tree=$gate
  (
    package=$tree/rtl/tk_pkg.sv
    if [ ${#sizes[@]} -gt 0 ]; then
      package=$work/$side.tk_pkg.sv
      python3 "$gate/dv/formal/reduce_pkg.py" "$tree/rtl/tk_pkg.sv" "$package" "${sizes[@]}" || exit 1
    fi
    elaborate "$tree" "$package" "$work/$side.raw.il" > "$work/$side.elab.ys"
    yosys -q -s "$work/$side.elab.ys" > "$work/$side.elab.log" 2>&1 || exit 1
    python3 "$gate/dv/mutants/reset_init.py" "$work/$side.raw.il" "$work/$side.init.il" || exit 1
    aig "$work/$side.init.il" "$work/$side.aig" > "$work/$side.aig.ys"
    yosys -q -s "$work/$side.aig.ys" > "$work/$side.aig.log" 2>&1 || exit 1
  ) > "$work/$side.log" 2>&1 &
done
failed=0
for job in $(jobs -p); do
  wait "$job" || failed=1
done
cat "$work"/gold.log "$work"/gate.log
echo "netlists $(( $(date +%s) - start )) s"
[ "$failed" -eq 0 ] || fail "netlist not built, see $work"
for side in gold gate; do
  [ -s "$work/$side.aig" ] || fail "no netlist of the $side tree"
  grep -q "^init " "$work/$side.aig.map" && fail "a flop of the $side tree has no initial value"
done

# Interface and flop counts from the AIGER headers
gold_header=$(head -c 200 "$work/gold.aig" | head -n 1)
gate_header=$(head -c 200 "$work/gate.aig" | head -n 1)
echo "gold $gold_header"
echo "gate $gate_header"
read -r _ _ gold_inputs _ gold_outputs _ <<< "$gold_header"
read -r _ _ gate_inputs _ gate_outputs _ <<< "$gate_header"
[ "$gold_inputs" = "$gate_inputs" ] && [ "$gold_outputs" = "$gate_outputs" ] \
  || fail "the two netlists have different ports"
[ "${gold_outputs:-0}" -gt 0 ] 2> /dev/null || fail "no output in the netlists"

# Sequential equivalence with register correspondence. Retiming and
# fraiging are left out, which took a quarter off the syndrome proof.
yosys-abc -c "dsec -r -m -f $work/gold.aig $work/gate.aig" > "$work.log" 2>&1
status=$?
cat "$work.log"
echo "proof time $(( $(date +%s) - start )) s"
verdict=$(grep -m 1 "^Networks are" "$work.log" | sed 's/[[:space:]]*Time =.*//')
if [ "$status" -eq 0 ] && [ "$verdict" = "Networks are equivalent." ]; then
  echo "TEST $name: PASS"
else
  fail "${verdict:-no verdict line}, checker exit $status"
fi
