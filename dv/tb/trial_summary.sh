#!/bin/sh
# =============================================================================
# trial_summary.sh : sum trial decode shards and check the targets
# =============================================================================
# usage: trial_summary.sh decode|miscorrect[-model] LOG...
# decode: at least 99 % decoded at every l and t. miscorrect: fewer than one
# miscorrection in 20,000 frames at every l and t. A shard that ran on the
# model alone fails the summary, unless the mode ends in -model, which takes
# only such shards and gives the model's figures.
mode=${1%-model}
source=rtl
[ "$mode" != "$1" ] && source=model
shift
case "$mode" in
  decode|miscorrect) ;;
  *) echo "trial_summary.sh: mode must be decode or miscorrect, optionally with -model"; exit 1 ;;
esac
[ $# -gt 0 ] || { echo "trial_summary.sh: no shard logs"; exit 1; }
for log in "$@"; do
  [ -f "$log" ] || { echo "trial_summary.sh: missing $log"; exit 1; }
done
cat "$@" | awk -v mode="$mode" -v source="$source" '
  /^TRIAL_DECODE / {
    key = $3 " " $5
    frames[key] += $11; decoded[key] += $13; failed[key] += $15; wrong[key] += $17
    for (k = 0; k < 4; k++) by[key, k] += $(19 + 2 * k)
    seen[key] = 1
    lines++
  }
  /^TEST .*: FAIL/ { broken = broken " " $2 }
  /^model-only run/ { model = model + 1 }
  END {
    bad = 0
    count = 0
    printf "%2s %4s %8s %8s %8s %8s %9s  %-27s  %s\n", "l", "t", "frames", "decoded", "failed", \
      "miscorr", "rate", "decoded by TRIAL 0/1/2/3", "target"
    for (l = 1; l <= 8; l++) for (t = 0; t <= 40; t++) {
      key = l " " t
      if (!(key in seen)) continue
      count++
      rate = frames[key] ? decoded[key] / frames[key] : 0
      if (mode == "decode") {
        ok = frames[key] > 0 && rate >= 0.99
        target = ">= 99 % decoded"
        need = 1000
      } else {
        ok = frames[key] > 0 && wrong[key] * 20000 < frames[key]
        target = "< 1 in 20000 miscorrected"
        need = 20000
      }
      if (!ok) bad = 1
      verdict = ok ? (frames[key] >= need ? "met" : "no miss at this count, the target needs " need " frames") : "MISSED"
      split_text = by[key, 0] "/" by[key, 1] "/" by[key, 2] "/" by[key, 3]
      printf "%2d %4d %8d %8d %8d %8d %8.4f%%  %-27s  %s: %s\n", l, t, frames[key], decoded[key], \
        failed[key], wrong[key], 100 * rate, split_text, target, verdict
    }
    if (count == 0) { print "no TRIAL_DECODE lines"; bad = 1 }
    if (broken != "") { print "shards failed:" broken; bad = 1 }
    if (source == "rtl" && model > 0) {
      print model " shards ran on the model alone and give no figure of the RTL"; bad = 1
    }
    if (source == "model" && model != lines) {
      print lines - model " shards ran on the block, not on the model alone"; bad = 1
    }
    if (source == "model") print "figures of the model alone, not of the RTL"
    exit bad
  }'
