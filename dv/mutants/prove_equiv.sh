#!/usr/bin/env bash
# =============================================================================
# prove_equiv.sh : eqy proof of a mutated unit against its gold tree
# =============================================================================
# Usage: dv/mutants/prove_equiv.sh NAME MODULE GOLD_ROOT WORK_DIR
# The gate is the tree that holds this script. PASS needs eqy's own
# DONE (PASS) line. A difference, an undecided partition, an error, a missing
# tool or gold tree is a failure.
set -u
name=$1
module=$2
gold=$3
work=$4
gate=$(cd "$(dirname "$0")/../.." && pwd)

fail() {
  echo "TEST $name: FAIL $1"
  exit 1
}

command -v eqy > /dev/null || fail "eqy not found"
[ -n "$gold" ] || fail "no gold tree, MUTANT_GOLD is not set"
[ -f "$gold/rtl/tk_irs.f" ] || fail "no source list in $gold"
[ "$gold" -ef "$gate" ] && fail "gold and gate are the same tree"

# Sources of the default build, package first
sources() {
  sed -e 's://.*$::' -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//' \
      -e '/^$/d' -e '/^+incdir/d' "$1/rtl/tk_irs.f" | sed "s:^:$1/:" | tr '\n' ' '
}

# SRAM macros as black boxes
boxes=""
for file in "$gate"/rtl/macros/*.sv; do
  boxes="$boxes --blackboxed-module $(basename "$file" .sv)"
done

# Assertions are compiled out as in the formal runs. The output FIFO and
# other arrays are mapped to flops, because the sat strategy skips every
# partition that holds a memory.
read_design() {
  echo "read_slang -DFORMAL -DTK_NO_SVA -I$1/rtl$boxes $(sources "$1") --top $module"
  echo "prep -top $module"
  echo "memory_map"
  echo "opt_clean"
}

rm -rf "$work" "$work.eqy" "$work.log" "$work".gold.* "$work".gate.*
mkdir -p "$(dirname "$work")"
{
  echo "[gold]"
  read_design "$gold"
  echo
  echo "[gate]"
  read_design "$gate"
  echo
  echo "[partition *]"
  echo 'merge /(.*)/ \1'
  echo
  echo "[strategy sat]"
  echo "use sat"
  echo "depth 5"
  echo "timeout 10"
  echo
  echo "[strategy pdr]"
  echo "use sby"
  echo "engine abc pdr"
} > "$work.eqy"

# Identical netlists need no proof. Both trees are read by the same script
# and written without source locations; only where the texts differ does
# eqy run.
start=$(date +%s)
for side in gold gate; do
  tree=$gold
  [ "$side" = gate ] && tree=$gate
  { read_design "$tree"; echo "attrmap -remove src"; echo "attrmap -modattr -remove src"
    echo "write_rtlil $work.$side.il"; } > "$work.$side.ys"
  yosys -q -s "$work.$side.ys" > "$work.$side.log" 2>&1 &
done
wait
if [ -s "$work.gold.il" ] && [ -s "$work.gate.il" ] && cmp -s "$work.gold.il" "$work.gate.il"; then
  echo "netlists identical after elaboration, $(( $(date +%s) - start )) s"
  echo "TEST $name: PASS"
  exit 0
fi

eqy -j 2 -d "$work" "$work.eqy" 2>&1 | tee "$work.log"
status=${PIPESTATUS[0]}
echo "eqy time $(( $(date +%s) - start )) s"

if [ "$status" -eq 0 ] && grep -q "DONE (PASS, rc=0)" "$work.log"; then
  echo "TEST $name: PASS"
else
  echo "TEST $name: FAIL eqy exit $status, not proved equivalent"
fi
